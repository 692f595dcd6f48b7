// Fail log of alb_mbist_diag: drain of the collar FIFOs into alb_ram, POP, and the DIAG item
// read-out (log records, fail counts, first fails, solutions).

module alb_mbist_diag_log #(
    parameter integer NUM_MEMS = 4,
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32,
    parameter integer ROW_W = 9,
    parameter integer SPARE_ROWS_MAX = 2,
    parameter integer SPARE_IOS_MAX = 1,
    /* verilator lint_off UNUSEDPARAM */  // every unit takes the full configuration
    parameter integer USER_ELEMENTS = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer FAIL_LOG_DEPTH = 16
) (
    clk,
    rst_n,
    state,
    run_start,
    cfg_log_all,
    run_count,
    wr_diag,
    wr_payload,
    fifo_valid,
    fifo_rec,
    fifo_pop,
    fifo_drop,
    first_valid,
    first_rec,
    fail_counts,
    log_busy,
    log_level,
    log_ovf,
    diag_echo,
    diag_data
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  localparam [LOG_CNT_W-1:0] LOG_FULL = FAIL_LOG_DEPTH[LOG_CNT_W-1:0];
  localparam integer LOG_LAST_I = FAIL_LOG_DEPTH - 1;
  localparam [LOG_IDX_W-1:0] LOG_LAST = LOG_LAST_I[LOG_IDX_W-1:0];
  localparam integer SUM_W = ((LOG_CNT_W > DIAG_NUM_W) ? LOG_CNT_W : DIAG_NUM_W) + 1;
  localparam [SUM_W-1:0] LOG_DEPTH_S = FAIL_LOG_DEPTH[SUM_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [STATE_W-1:0] state;
  input wire run_start;
  input wire cfg_log_all;
  input wire [RUN_CNT_W-1:0] run_count;
  input wire wr_diag;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PAYLOAD_W-1:0] wr_payload;  // the DIAG fields
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_MEMS-1:0] fifo_valid;
  input wire [NUM_MEMS*FREC_W-1:0] fifo_rec;
  output wire [NUM_MEMS-1:0] fifo_pop;
  input wire [NUM_MEMS-1:0] fifo_drop;
  input wire [2*NUM_MEMS-1:0] first_valid;  // SRAM n, pass p at bit 2n + p
  input wire [2*NUM_MEMS*FREC_W-1:0] first_rec;
  input wire [NUM_MEMS*DCNT_W-1:0] fail_counts;
  output wire log_busy;
  output wire [LOG_CNT_W-1:0] log_level;
  output wire log_ovf;
  output wire [DIAG_IDX_W-1:0] diag_echo;
  output wire [DITEM_W-1:0] diag_data;

  // ---------------------------------------------------------------- log state
  reg [LOG_IDX_W-1:0] head_reg;  // oldest record
  reg [LOG_IDX_W-1:0] tail_reg;  // next free entry
  reg [LOG_CNT_W-1:0] level_reg;
  reg [SEQ_W-1:0] next_seq_reg;  // records logged so far in the run
  reg [SEQ_W-1:0] head_seq_reg;  // the head record's sequence number (records popped so far)
  reg ovf_reg;

  // ---------------------------------------------------------------- drain: lowest-index FIFO head
  reg [NUM_MEMS-1:0] drain_sel;  // one-hot
  reg [MEM_IDX_W-1:0] drain_mem;
  reg [FREC_W-1:0] drain_rec;
  reg lower_valid;
  integer n;
  integer i;

  always @* begin
    drain_sel   = {NUM_MEMS{1'b0}};
    drain_mem   = {MEM_IDX_W{1'b0}};
    drain_rec   = {FREC_W{1'b0}};
    lower_valid = 1'b0;
    for (n = 0; n < NUM_MEMS; n = n + 1) begin
      if (fifo_valid[n] && !lower_valid) begin
        drain_sel[n] = 1'b1;
        drain_mem = n[MEM_IDX_W-1:0];
        drain_rec = fifo_rec[n*FREC_W+:FREC_W];
      end
      lower_valid = lower_valid || fifo_valid[n];
    end
  end

  // Log mode all keeps every record during a run: the drain waits while the log is full (the
  // credits then stall op issue). Otherwise a record meeting a full log is dropped. Outside a run
  // (after an abort) the FIFOs always empty, so nothing stale reaches the next run.
  wire any_valid = |fifo_valid;
  wire log_full = (level_reg == LOG_FULL);
  wire in_run = (state != ST_IDLE) && (state != ST_DONE) && (state != ST_ABORT);
  wire keep_all = (cfg_log_all == LOG_ALL) && in_run;
  wire take = any_valid && (!log_full || !keep_all);
  wire push = any_valid && !log_full && !run_start;
  wire discard = any_valid && log_full && !keep_all;

  wire [LOG_W-1:0] entry;
  assign entry[LOG_MEM_LSB+:MEM_IDX_W] = drain_mem;
  assign entry[LOG_REC_LSB+:FREC_W] = drain_rec;
  assign entry[LOG_SEQ_LSB+:SEQ_W] = next_seq_reg;

  assign fifo_pop = drain_sel & {NUM_MEMS{take}};

  // ---------------------------------------------------------------- POP: the head, named exactly
  wire pop_req = wr_diag && wr_payload[DIAG_POP_BIT];
  wire [RUN_CNT_W-1:0] pop_run = wr_payload[DIAG_POP_RUN_LSB+:RUN_CNT_W];
  wire [SEQ_W-1:0] pop_seq = wr_payload[DIAG_POP_SEQ_LSB+:SEQ_W];
  wire pop = pop_req && (level_reg != {LOG_CNT_W{1'b0}}) && (pop_run == run_count) &&
      (pop_seq == head_seq_reg) && !run_start;

  // ---------------------------------------------------------------- log registers
  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      head_reg <= {LOG_IDX_W{1'b0}};
      tail_reg <= {LOG_IDX_W{1'b0}};
      level_reg <= {LOG_CNT_W{1'b0}};
      next_seq_reg <= {SEQ_W{1'b0}};
      head_seq_reg <= {SEQ_W{1'b0}};
      ovf_reg <= 1'b0;
    end else begin
      if (push) begin
        tail_reg <= (tail_reg == LOG_LAST) ? {LOG_IDX_W{1'b0}} : tail_reg + 1'b1;
        next_seq_reg <= next_seq_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= (head_reg == LOG_LAST) ? {LOG_IDX_W{1'b0}} : head_reg + 1'b1;
        head_seq_reg <= head_seq_reg + 1'b1;
      end
      if (push && !pop) begin
        level_reg <= level_reg + 1'b1;
      end else if (pop && !push) begin
        level_reg <= level_reg - 1'b1;
      end
      if (discard || (|fifo_drop)) begin
        ovf_reg <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- DIAG index and log read
  // Item k of class log is the k-th record from the head, read through the RAM's registered port;
  // its valid bit is registered beside it from the same pre-edge state.
  reg [DIAG_IDX_W-1:0] diag_idx_reg;

  wire [DIAG_CLASS_W-1:0] idx_class = diag_idx_reg[DIAG_IDX_W-1-:DIAG_CLASS_W];
  wire [DIAG_NUM_W-1:0] idx_num = diag_idx_reg[DIAG_NUM_W-1:0];
  wire [SUM_W-1:0] rd_sum = {{(SUM_W - LOG_IDX_W) {1'b0}}, head_reg} +
      {{(SUM_W - DIAG_NUM_W) {1'b0}}, idx_num};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] rd_wrap = (rd_sum >= LOG_DEPTH_S) ? rd_sum - LOG_DEPTH_S : rd_sum;  // < depth
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LOG_IDX_W-1:0] rd_addr = rd_wrap[LOG_IDX_W-1:0];
  wire log_item_valid = (idx_class == DIAG_CLASS_LOG) &&
      ({{(SUM_W - DIAG_NUM_W) {1'b0}}, idx_num} < {{(SUM_W - LOG_CNT_W) {1'b0}}, level_reg});
  wire [LOG_W-1:0] rd_entry;

  alb_ram #(
      .DEPTH(FAIL_LOG_DEPTH),
      .WIDTH(LOG_W)
  ) u_log_ram (
      .clk(clk),
      .wr_en(push),
      .wr_addr(tail_reg),
      .wr_data(entry),
      .rd_en(1'b1),
      .rd_addr(rd_addr),
      .rd_data(rd_entry)
  );

  // ---------------------------------------------------------------- item data
  reg [DIAG_IDX_W-1:0] idx_d1_reg;  // the index the RAM read and valid bit belong to
  reg log_valid_d1_reg;
  reg [RUN_CNT_W-1:0] run_d1_reg;
  reg [DIAG_IDX_W-1:0] echo_reg;
  reg [DITEM_W-1:0] data_reg;
  reg [DITEM_W-1:0] data_next;

  wire [DIAG_CLASS_W-1:0] d1_class = idx_d1_reg[DIAG_IDX_W-1-:DIAG_CLASS_W];
  wire [DIAG_NUM_W-1:0] d1_num = idx_d1_reg[DIAG_NUM_W-1:0];

  // An undefined item, or one with its valid bit 0, reads 0: RAM and record storage are not reset.
  always @* begin
    data_next = {DITEM_W{1'b0}};
    case (d1_class)
      DIAG_CLASS_LOG: begin
        if (log_valid_d1_reg) begin
          data_next[DLOG_VALID_BIT] = 1'b1;
          data_next[DLOG_ENTRY_LSB+:LOG_W] = rd_entry;
          data_next[DLOG_RUN_LSB+:RUN_CNT_W] = run_d1_reg;
        end
      end
      DIAG_CLASS_COUNT: begin
        for (i = 0; i < NUM_MEMS; i = i + 1) begin
          if (d1_num == i[DIAG_NUM_W-1:0]) begin
            data_next[DCNT_W-1:0] = fail_counts[i*DCNT_W+:DCNT_W];
          end
        end
      end
      DIAG_CLASS_FIRST: begin
        for (i = 0; i < 2 * NUM_MEMS; i = i + 1) begin
          if (d1_num == i[DIAG_NUM_W-1:0] && first_valid[i]) begin
            data_next[DFIRST_VALID_BIT] = 1'b1;
            data_next[DFIRST_REC_LSB+:FREC_W] = first_rec[i*FREC_W+:FREC_W];
          end
        end
      end
      default: begin
        // DIAG_CLASS_SOLUTION: no analysis in this build, so no valid solution; others undefined.
        data_next = {DITEM_W{1'b0}};
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      diag_idx_reg <= {DIAG_IDX_W{1'b0}};
      idx_d1_reg <= {DIAG_IDX_W{1'b0}};
      log_valid_d1_reg <= 1'b0;
      run_d1_reg <= {RUN_CNT_W{1'b0}};
      echo_reg <= {DIAG_IDX_W{1'b0}};
      data_reg <= {DITEM_W{1'b0}};
    end else begin
      if (wr_diag) begin
        diag_idx_reg <= wr_payload[DIAG_INDEX_LSB+:DIAG_IDX_W];
      end
      idx_d1_reg <= diag_idx_reg;
      log_valid_d1_reg <= log_item_valid;
      run_d1_reg <= run_count;
      echo_reg <= idx_d1_reg;
      data_reg <= data_next;
    end
  end

  // ---------------------------------------------------------------- outputs
  reg log_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      log_busy_reg <= 1'b0;
    end else begin
      log_busy_reg <= any_valid;
    end
  end

  assign log_busy  = log_busy_reg;
  assign log_level = level_reg;
  assign log_ovf   = ovf_reg;
  assign diag_echo = echo_reg;
  assign diag_data = data_reg;

endmodule
