// MBIST collar, one per SRAM: functional mux, op bus input register, count mapping, background,
// test op register, expected-data pipeline, compare, fail FIFO, first fails and repair register.

module alb_mbist_collar #(
    /* verilator lint_off UNUSEDPARAM */  // the block maxima size the shared definitions
    parameter integer NUM_MEMS = 4,
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32,
    parameter integer ROW_W = 9,
    parameter integer SPARE_ROWS_MAX = 2,
    parameter integer SPARE_IOS_MAX = 1,
    parameter integer USER_ELEMENTS = 16,
    parameter integer FAIL_LOG_DEPTH = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer MEM_ADDR_W = 12,
    parameter integer MEM_DATA_W = 32,
    parameter integer MEM_MUX_LOG2 = 3,
    parameter integer MEM_SPARE_ROWS = 2,
    parameter integer MEM_SPARE_IOS = 1,
    parameter integer MEM_READ_LAT = 1
) (
    clk,
    rst_n,
    por_n,
    s_ce,
    s_we,
    s_addr,
    s_wdata,
    s_wmask,
    s_rdata,
    m_ce,
    m_we,
    m_addr,
    m_wdata,
    m_wmask,
    m_rdata,
    m_rep_row_en,
    m_rep_row,
    m_rep_io_en,
    m_rep_io,
    test_en,
    repair_off,
    cfg_row_fast,
    op_valid,
    op_write,
    op_data,
    op_count,
    op_bg,
    op_elem,
    op_idx,
    op_pass,
    op_cancel,
    credit_ret,
    busy,
    fail_valid,
    fail_pass,
    fifo_drop,
    fifo_valid,
    fifo_rec,
    fifo_pop,
    first_valid,
    first_rec,
    rep_wr,
    rep_word,
    rep_verified,
    rep_reg,
    unverified,
    run_start
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  // ---------------------------------------------------------------- this SRAM's geometry
  localparam integer MEM_ROW_W = MEM_ADDR_W - MEM_MUX_LOG2;
  localparam integer MEM_IO_W = (MEM_DATA_W > 1) ? $clog2(MEM_DATA_W) : 1;
  localparam integer MEM_BG_MAX = $clog2(MEM_DATA_W);  // highest b_k code this width has
  localparam integer BG_CODES = 1 << BG_W;
  // Repair port widths: one tied-off bit when the SRAM has no spare of that kind.
  localparam integer REP_ROWS_PORT = (MEM_SPARE_ROWS > 0) ? MEM_SPARE_ROWS : 1;
  localparam integer REP_ROW_PORT_W = (MEM_SPARE_ROWS > 0) ? MEM_SPARE_ROWS * MEM_ROW_W : 1;
  localparam integer REP_IOS_PORT = (MEM_SPARE_IOS > 0) ? MEM_SPARE_IOS : 1;
  localparam integer REP_IO_PORT_W = (MEM_SPARE_IOS > 0) ? MEM_SPARE_IOS * MEM_IO_W : 1;

  localparam integer NUM_PASSES = 2;  // test and verify
  localparam integer CREDIT_RET_W = 2;  // 0..2 credits a cycle

  // Tag: the op's fields that only travel to the record.
  localparam integer TAG_ELEM_LSB = 0;
  localparam integer TAG_OP_LSB = TAG_ELEM_LSB + ELEM_IDX_W;
  localparam integer TAG_PASS_BIT = TAG_OP_LSB + OP_IDX_W;
  localparam integer TAG_BG_LSB = TAG_PASS_BIT + 1;
  localparam integer TAG_W = TAG_BG_LSB + BG_W;

  // What a read carries through the SRAM's latency: expected word, address, tag.
  localparam integer SIDE_WORD_LSB = 0;
  localparam integer SIDE_ADDR_LSB = SIDE_WORD_LSB + MEM_DATA_W;
  localparam integer SIDE_TAG_LSB = SIDE_ADDR_LSB + MEM_ADDR_W;
  localparam integer SIDE_W = SIDE_TAG_LSB + TAG_W;

  localparam integer FIFO_PTR_W = (FIFO_DEPTH > 1) ? $clog2(FIFO_DEPTH) : 1;
  localparam integer FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam [31:0] FIFO_DEPTH_32 = FIFO_DEPTH;
  localparam [FIFO_CNT_W-1:0] FIFO_FULL = FIFO_DEPTH_32[FIFO_CNT_W-1:0];
  localparam [FIFO_PTR_W-1:0] FIFO_LAST = FIFO_DEPTH_32[FIFO_PTR_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire por_n;
  input wire s_ce;
  input wire s_we;
  input wire [MEM_ADDR_W-1:0] s_addr;
  input wire [MEM_DATA_W-1:0] s_wdata;
  input wire [MEM_DATA_W-1:0] s_wmask;
  output wire [MEM_DATA_W-1:0] s_rdata;
  output wire m_ce;
  output wire m_we;
  output wire [MEM_ADDR_W-1:0] m_addr;
  output wire [MEM_DATA_W-1:0] m_wdata;
  output wire [MEM_DATA_W-1:0] m_wmask;
  input wire [MEM_DATA_W-1:0] m_rdata;
  output wire [REP_ROWS_PORT-1:0] m_rep_row_en;
  output wire [REP_ROW_PORT_W-1:0] m_rep_row;
  output wire [REP_IOS_PORT-1:0] m_rep_io_en;
  output wire [REP_IO_PORT_W-1:0] m_rep_io;
  input wire test_en;
  input wire repair_off;
  /* verilator lint_off UNUSEDSIGNAL */  // one column (mux 1): both orders are one mapping
  input wire cfg_row_fast;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire op_valid;
  input wire op_write;
  input wire op_data;
  input wire [CNT_W-1:0] op_count;
  input wire [BG_W-1:0] op_bg;
  input wire [ELEM_IDX_W-1:0] op_elem;
  input wire [OP_IDX_W-1:0] op_idx;
  input wire op_pass;
  input wire op_cancel;
  output wire [CREDIT_RET_W-1:0] credit_ret;
  output wire busy;
  output wire fail_valid;
  output wire fail_pass;
  output wire fifo_drop;
  output wire fifo_valid;
  output wire [FREC_W-1:0] fifo_rec;
  input wire fifo_pop;
  output wire [NUM_PASSES-1:0] first_valid;
  output wire [NUM_PASSES*FREC_W-1:0] first_rec;
  input wire rep_wr;
  // Slots and bits past this SRAM's geometry are 0 in a checked word.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RWORD_W-1:0] rep_word;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rep_verified;  // pulse: a clean verify of the held repair
  output wire [RWORD_W-1:0] rep_reg;
  output wire unverified;
  input wire run_start;

  // Codes 1..MEM_BG_MAX whose background b_k has bit i set: bit i of b_k is bit k - 1 of i.
  function [BG_CODES-1:0] bg_codes_with_bit;
    input integer bit_idx;
    integer k;
    begin
      bg_codes_with_bit = {BG_CODES{1'b0}};
      for (k = 1; k <= MEM_BG_MAX && k < BG_CODES - 1; k = k + 1) begin
        bg_codes_with_bit[k] = bit_idx[k-1];
      end
    end
  endfunction

  genvar i;
  genvar r;

  // ---------------------------------------------------------------- test mode
  reg test_mode_reg;  // mux select; test_en changes only between runs

  always @(posedge clk) begin
    if (!rst_n) begin
      test_mode_reg <= 1'b0;
    end else begin
      test_mode_reg <= test_en;
    end
  end

  // ---------------------------------------------------------------- op bus input register
  reg in_valid_reg;
  reg in_write_reg;
  reg in_data_reg;
  reg [CNT_W-1:0] in_count_reg;
  reg [TAG_W-1:0] in_tag_reg;

  wire in_load = op_valid & test_en;  // the bus is shared: a disabled SRAM ignores it

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= in_load & ~op_cancel;
    end
  end

  always @(posedge clk) begin
    if (in_load) begin
      in_write_reg <= op_write;
      in_data_reg <= op_data;
      in_count_reg <= op_count;
      in_tag_reg[TAG_ELEM_LSB+:ELEM_IDX_W] <= op_elem;
      in_tag_reg[TAG_OP_LSB+:OP_IDX_W] <= op_idx;
      in_tag_reg[TAG_PASS_BIT] <= op_pass;
      in_tag_reg[TAG_BG_LSB+:BG_W] <= op_bg;
    end
  end

  // ---------------------------------------------------------------- count mapping
  wire in_range;  // count below this SRAM's word count
  wire [MEM_ADDR_W-1:0] map_addr;
  wire checker_bit;  // row[0] ^ column[0]

  generate
    if (CNT_W > MEM_ADDR_W) begin : g_range
      assign in_range = ~|in_count_reg[CNT_W-1:MEM_ADDR_W];
    end else begin : g_range_full
      assign in_range = 1'b1;
    end

    if (MEM_MUX_LOG2 > 0) begin : g_map
      // Row-fast: the count's low bits are the row, the next ones the column.
      wire [MEM_ADDR_W-1:0] row_fast_addr = {
        in_count_reg[MEM_ROW_W-1:0], in_count_reg[MEM_ROW_W+:MEM_MUX_LOG2]
      };
      assign map_addr = cfg_row_fast ? row_fast_addr : in_count_reg[MEM_ADDR_W-1:0];
      assign checker_bit = map_addr[MEM_MUX_LOG2] ^ map_addr[0];
    end else begin : g_map_no_mux
      assign map_addr = in_count_reg[MEM_ADDR_W-1:0];
      assign checker_bit = map_addr[0];  // one column: row[0]
    end
  endgenerate

  // ---------------------------------------------------------------- background and word
  wire [BG_W-1:0] in_bg = in_tag_reg[TAG_BG_LSB+:BG_W];
  wire [MEM_DATA_W-1:0] bg_word;
  wire [MEM_DATA_W-1:0] op_word = bg_word ^ {MEM_DATA_W{in_data_reg}};

  generate
    for (i = 0; i < MEM_DATA_W; i = i + 1) begin : g_bg
      localparam [BG_CODES-1:0] CODES_SET = bg_codes_with_bit(i);  // a code past MEM_BG_MAX: b0
      assign bg_word[i] = (in_bg == BG_CHECKER) ? checker_bit : CODES_SET[in_bg];
    end
  endgenerate

  // ---------------------------------------------------------------- test op register
  reg test_op_valid_reg;  // m_ce in test mode
  reg test_op_we_reg;
  reg [MEM_ADDR_W-1:0] test_op_addr_reg;
  reg [MEM_DATA_W-1:0] test_op_word_reg;  // write data, or the expected word of a read
  reg [TAG_W-1:0] test_op_tag_reg;

  wire test_op_load = in_valid_reg & in_range;  // counts past the SRAM's size do nothing
  wire test_op_read = test_op_valid_reg & ~test_op_we_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      test_op_valid_reg <= 1'b0;
      test_op_we_reg <= 1'b0;
    end else begin
      test_op_valid_reg <= test_op_load & ~op_cancel;
      test_op_we_reg <= test_op_load & in_write_reg & ~op_cancel;
    end
  end

  always @(posedge clk) begin
    if (test_op_load) begin
      test_op_addr_reg <= map_addr;
      test_op_word_reg <= op_word;
      test_op_tag_reg  <= in_tag_reg;
    end
  end

  // ---------------------------------------------------------------- functional mux
  assign m_ce = test_mode_reg ? test_op_valid_reg : s_ce;
  assign m_we = test_mode_reg ? test_op_we_reg : s_we;
  assign m_addr = test_mode_reg ? test_op_addr_reg : s_addr;
  assign m_wdata = test_mode_reg ? test_op_word_reg : s_wdata;
  assign m_wmask = test_mode_reg ? {MEM_DATA_W{1'b1}} : s_wmask;
  assign s_rdata = test_mode_reg ? {MEM_DATA_W{1'b0}} : m_rdata;

  // ---------------------------------------------------------------- reads through the SRAM latency
  // Stage 0 loads when the SRAM takes the read; the last stage is the one before the edge that
  // samples m_rdata. Writes go no further than the test op register.
  reg [MEM_READ_LAT-1:0] lat_valid_reg;
  reg [MEM_READ_LAT*SIDE_W-1:0] lat_side_reg;
  wire [MEM_READ_LAT-1:0] lat_valid_in;
  wire [MEM_READ_LAT*SIDE_W-1:0] lat_side_in;

  assign lat_valid_in[0] = test_op_read;
  assign lat_side_in[0+:SIDE_W] = {test_op_tag_reg, test_op_addr_reg, test_op_word_reg};

  generate
    for (i = 1; i < MEM_READ_LAT; i = i + 1) begin : g_lat
      assign lat_valid_in[i] = lat_valid_reg[i-1];
      assign lat_side_in[i*SIDE_W+:SIDE_W] = lat_side_reg[(i-1)*SIDE_W+:SIDE_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      lat_valid_reg <= {MEM_READ_LAT{1'b0}};
    end else begin
      lat_valid_reg <= lat_valid_in & {MEM_READ_LAT{~op_cancel}};
    end
  end

  integer stage;
  always @(posedge clk) begin
    for (stage = 0; stage < MEM_READ_LAT; stage = stage + 1) begin
      if (lat_valid_in[stage]) begin
        lat_side_reg[stage*SIDE_W+:SIDE_W] <= lat_side_in[stage*SIDE_W+:SIDE_W];
      end
    end
  end

  // ---------------------------------------------------------------- read register
  reg rd_valid_reg;
  reg [SIDE_W-1:0] rd_side_reg;
  reg [MEM_DATA_W-1:0] rd_data_reg;

  wire rd_load = lat_valid_reg[MEM_READ_LAT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= rd_load & ~op_cancel;
    end
  end

  always @(posedge clk) begin
    if (rd_load) begin
      rd_side_reg <= lat_side_reg[(MEM_READ_LAT-1)*SIDE_W+:SIDE_W];
      rd_data_reg <= m_rdata;
    end
  end

  // ---------------------------------------------------------------- compare register
  wire [MEM_DATA_W-1:0] rd_diff = rd_side_reg[SIDE_WORD_LSB+:MEM_DATA_W] ^ rd_data_reg;
  wire [MEM_DATA_W-1:0] rd_vec;  // X or Z on a read bit counts as a fail

  generate
    for (i = 0; i < MEM_DATA_W; i = i + 1) begin : g_cmp
      assign rd_vec[i] = rd_diff[i] !== 1'b0;
    end
  endgenerate

  wire rd_fails = |rd_vec;

  reg cmp_fail_reg;  // a failing read
  reg cmp_clean_reg;  // a read that matched
  reg [MEM_DATA_W-1:0] cmp_vec_reg;
  reg [MEM_ADDR_W-1:0] cmp_addr_reg;
  reg [TAG_W-1:0] cmp_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_fail_reg  <= 1'b0;
      cmp_clean_reg <= 1'b0;
    end else begin
      cmp_fail_reg  <= rd_valid_reg & rd_fails & ~op_cancel;
      cmp_clean_reg <= rd_valid_reg & ~rd_fails & ~op_cancel;
    end
  end

  always @(posedge clk) begin
    if (rd_valid_reg) begin
      cmp_vec_reg  <= rd_vec;
      cmp_addr_reg <= rd_side_reg[SIDE_ADDR_LSB+:MEM_ADDR_W];
      cmp_tag_reg  <= rd_side_reg[SIDE_TAG_LSB+:TAG_W];
    end
  end

  // Record in the shared layout, address and vector zero-extended to the maxima.
  wire [FREC_W-1:0] cmp_rec;
  wire cmp_pass = cmp_tag_reg[TAG_PASS_BIT];

  assign cmp_rec[FREC_PASS_BIT] = cmp_pass;
  assign cmp_rec[FREC_ELEM_LSB+:ELEM_IDX_W] = cmp_tag_reg[TAG_ELEM_LSB+:ELEM_IDX_W];
  assign cmp_rec[FREC_OP_LSB+:OP_IDX_W] = cmp_tag_reg[TAG_OP_LSB+:OP_IDX_W];
  assign cmp_rec[FREC_BG_LSB+:BG_W] = cmp_tag_reg[TAG_BG_LSB+:BG_W];

  generate
    if (ADDR_W > MEM_ADDR_W) begin : g_rec_addr_ext
      assign cmp_rec[FREC_ADDR_LSB+:ADDR_W] = {{(ADDR_W - MEM_ADDR_W) {1'b0}}, cmp_addr_reg};
    end else begin : g_rec_addr
      assign cmp_rec[FREC_ADDR_LSB+:ADDR_W] = cmp_addr_reg;
    end

    if (DATA_W > MEM_DATA_W) begin : g_rec_vec_ext
      assign cmp_rec[FREC_VEC_LSB+:DATA_W] = {{(DATA_W - MEM_DATA_W) {1'b0}}, cmp_vec_reg};
    end else begin : g_rec_vec
      assign cmp_rec[FREC_VEC_LSB+:DATA_W] = cmp_vec_reg;
    end
  endgenerate

  assign fail_valid = cmp_fail_reg;
  assign fail_pass  = cmp_pass;

  // ---------------------------------------------------------------- fail FIFO
  // Flops: 8 entries, and a record pushed at one edge must be at the head for the next.
  reg [FREC_W-1:0] fifo_entry_reg[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] fifo_wr_ptr_reg;
  reg [FIFO_PTR_W-1:0] fifo_rd_ptr_reg;
  reg [FIFO_CNT_W-1:0] fifo_count_reg;
  reg [FIFO_CNT_W-1:0] fifo_count_next;

  wire fifo_clear = op_cancel | run_start;  // nothing of an aborted run reaches the next one
  wire fifo_take = fifo_pop & fifo_valid;
  wire fifo_room = (fifo_count_reg != FIFO_FULL) | fifo_take;  // room after this edge's pop
  wire fifo_push = cmp_fail_reg & fifo_room;

  assign fifo_drop  = cmp_fail_reg & ~fifo_room;
  assign fifo_valid = fifo_count_reg != {FIFO_CNT_W{1'b0}};
  assign fifo_rec   = fifo_entry_reg[fifo_rd_ptr_reg];

  always @* begin
    fifo_count_next = fifo_count_reg;
    if (fifo_push && !fifo_take) begin
      fifo_count_next = fifo_count_reg + 1'b1;
    end else if (fifo_take && !fifo_push) begin
      fifo_count_next = fifo_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || fifo_clear) begin
      fifo_wr_ptr_reg <= {FIFO_PTR_W{1'b0}};
      fifo_rd_ptr_reg <= {FIFO_PTR_W{1'b0}};
      fifo_count_reg  <= {FIFO_CNT_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr_reg <= (fifo_wr_ptr_reg == FIFO_LAST) ? {FIFO_PTR_W{1'b0}} :
            fifo_wr_ptr_reg + 1'b1;
      end
      if (fifo_take) begin
        fifo_rd_ptr_reg <= (fifo_rd_ptr_reg == FIFO_LAST) ? {FIFO_PTR_W{1'b0}} :
            fifo_rd_ptr_reg + 1'b1;
      end
      fifo_count_reg <= fifo_count_next;
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_entry_reg[fifo_wr_ptr_reg] <= cmp_rec;
    end
  end

  // ---------------------------------------------------------------- credits and busy
  assign credit_ret = {1'b0, cmp_clean_reg} + {1'b0, fifo_take};
  assign busy = in_valid_reg | test_op_valid_reg | (|lat_valid_reg) | rd_valid_reg |
      cmp_fail_reg | cmp_clean_reg | fifo_valid;

  // ---------------------------------------------------------------- first fail of each pass
  reg [NUM_PASSES-1:0] first_valid_reg;
  reg [NUM_PASSES*FREC_W-1:0] first_rec_reg;

  generate
    for (i = 0; i < NUM_PASSES; i = i + 1) begin : g_first
      localparam [0:0] PASS_CODE = i;
      wire keep = cmp_fail_reg & (cmp_pass == PASS_CODE) & ~first_valid_reg[i];

      always @(posedge clk) begin
        if (!rst_n || run_start) begin
          first_valid_reg[i] <= 1'b0;
        end else if (keep) begin
          first_valid_reg[i] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (keep) begin
          first_rec_reg[i*FREC_W+:FREC_W] <= cmp_rec;
        end
      end
    end
  endgenerate

  assign first_valid = first_valid_reg;
  assign first_rec   = first_rec_reg;

  // ---------------------------------------------------------------- repair register (por_n)
  reg  rep_apply_reg;
  reg  unverified_reg;

  // Drive the port; an analysis pass forces it off. Unused by an SRAM without spares.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rep_on = rep_apply_reg & ~repair_off;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!por_n) begin
      rep_apply_reg  <= 1'b0;
      unverified_reg <= 1'b0;
    end else if (rep_wr) begin
      rep_apply_reg  <= rep_word[RW_APPLY_BIT];
      unverified_reg <= 1'b1;
    end else if (rep_verified) begin
      unverified_reg <= 1'b0;
    end
  end

  assign rep_reg[RW_APPLY_BIT] = rep_apply_reg;
  assign unverified = unverified_reg;

  // Slot layout in the word: enable at the slot's LSB, the row or IO above it.
  generate
    for (r = 0; r < SPARE_ROWS_MAX; r = r + 1) begin : g_row_slot
      localparam integer SLOT_LSB = RW_ROWS_LSB + r * RW_ROW_SLOT_W;
      if (r < MEM_SPARE_ROWS) begin : g_used
        reg en_reg;
        reg [MEM_ROW_W-1:0] row_reg;
        reg port_en_reg;
        reg [MEM_ROW_W-1:0] port_row_reg;

        always @(posedge clk) begin
          if (!por_n) begin
            en_reg  <= 1'b0;
            row_reg <= {MEM_ROW_W{1'b0}};
          end else if (rep_wr) begin
            en_reg  <= rep_word[SLOT_LSB];
            row_reg <= rep_word[SLOT_LSB+1+:MEM_ROW_W];
          end
        end

        always @(posedge clk) begin
          if (!por_n) begin
            port_en_reg  <= 1'b0;
            port_row_reg <= {MEM_ROW_W{1'b0}};
          end else begin
            port_en_reg  <= rep_on & en_reg;
            port_row_reg <= (rep_on & en_reg) ? row_reg : {MEM_ROW_W{1'b0}};
          end
        end

        assign m_rep_row_en[r] = port_en_reg;
        assign m_rep_row[r*MEM_ROW_W+:MEM_ROW_W] = port_row_reg;
        assign rep_reg[SLOT_LSB] = en_reg;
        if (ROW_W > MEM_ROW_W) begin : g_ext
          assign rep_reg[SLOT_LSB+1+:ROW_W] = {{(ROW_W - MEM_ROW_W) {1'b0}}, row_reg};
        end else begin : g_full
          assign rep_reg[SLOT_LSB+1+:ROW_W] = row_reg;
        end
      end else begin : g_absent
        assign rep_reg[SLOT_LSB+:RW_ROW_SLOT_W] = {RW_ROW_SLOT_W{1'b0}};
      end
    end

    for (r = 0; r < SPARE_IOS_MAX; r = r + 1) begin : g_io_slot
      localparam integer SLOT_LSB = RW_IOS_LSB + r * RW_IO_SLOT_W;
      if (r < MEM_SPARE_IOS) begin : g_used
        reg en_reg;
        reg [MEM_IO_W-1:0] io_reg;
        reg port_en_reg;
        reg [MEM_IO_W-1:0] port_io_reg;

        always @(posedge clk) begin
          if (!por_n) begin
            en_reg <= 1'b0;
            io_reg <= {MEM_IO_W{1'b0}};
          end else if (rep_wr) begin
            en_reg <= rep_word[SLOT_LSB];
            io_reg <= rep_word[SLOT_LSB+1+:MEM_IO_W];
          end
        end

        always @(posedge clk) begin
          if (!por_n) begin
            port_en_reg <= 1'b0;
            port_io_reg <= {MEM_IO_W{1'b0}};
          end else begin
            port_en_reg <= rep_on & en_reg;
            port_io_reg <= (rep_on & en_reg) ? io_reg : {MEM_IO_W{1'b0}};
          end
        end

        assign m_rep_io_en[r] = port_en_reg;
        assign m_rep_io[r*MEM_IO_W+:MEM_IO_W] = port_io_reg;
        assign rep_reg[SLOT_LSB] = en_reg;
        if (IO_W > MEM_IO_W) begin : g_ext
          assign rep_reg[SLOT_LSB+1+:IO_W] = {{(IO_W - MEM_IO_W) {1'b0}}, io_reg};
        end else begin : g_full
          assign rep_reg[SLOT_LSB+1+:IO_W] = io_reg;
        end
      end else begin : g_absent
        assign rep_reg[SLOT_LSB+:RW_IO_SLOT_W] = {RW_IO_SLOT_W{1'b0}};
      end
    end

    if (MEM_SPARE_ROWS == 0) begin : g_no_rows
      assign m_rep_row_en = 1'b0;
      assign m_rep_row = 1'b0;
    end
    if (MEM_SPARE_IOS == 0) begin : g_no_ios
      assign m_rep_io_en = 1'b0;
      assign m_rep_io = 1'b0;
    end
  endgenerate

endmodule
