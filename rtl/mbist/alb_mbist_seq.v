// MBIST run controller: CONFIG register, run state machine, background, element, count and op
// loops, pauses, per-collar credits, the registered op bus, test-mode requests and the abort.

module alb_mbist_seq #(
    parameter integer NUM_MEMS = 4,
    parameter integer ADDR_W = 12,
    /* verilator lint_off UNUSEDPARAM */  // every unit takes the configuration maxima
    parameter integer DATA_W = 32,
    parameter integer ROW_W = 9,
    parameter integer SPARE_ROWS_MAX = 2,
    parameter integer SPARE_IOS_MAX = 1,
    parameter integer USER_ELEMENTS = 16,
    parameter integer FAIL_LOG_DEPTH = 16,
    /* verilator lint_on UNUSEDPARAM */
    // Per-SRAM geometry, one GEOM_W-bit field per SRAM, SRAM n at [8n+7:8n].
    parameter [8*NUM_MEMS-1:0] MEM_ADDR_W = {8'd8, 8'd10, 8'd12, 8'd12},
    parameter [8*NUM_MEMS-1:0] MEM_DATA_W = {8'd16, 8'd32, 8'd32, 8'd32}
) (
    clk,
    rst_n,
    wr_config,
    wr_control,
    wr_payload,
    cfg_algo,
    cfg_mem_en,
    cfg_bg,
    cfg_bg_set,
    cfg_row_fast,
    cfg_pause,
    cfg_mode,
    cfg_log_all,
    cfg_applied,
    check_code,
    state,
    run_active,
    pass,
    run_start,
    check_fail,
    run_done,
    run_abort,
    progress,
    elem_idx,
    cur_elem,
    cur_last,
    next_elem,
    next_idx,
    next_last,
    op_valid,
    op_write,
    op_data,
    op_count,
    op_bg,
    op_elem,
    op_idx,
    op_pass,
    op_cancel,
    test_en,
    repair_off,
    mbist_active,
    credit_ret,
    collar_busy,
    log_busy
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire wr_config;
  input wire wr_control;
  input wire [PAYLOAD_W-1:0] wr_payload;
  output wire [ALGO_W-1:0] cfg_algo;
  output wire [NUM_MEMS-1:0] cfg_mem_en;
  output wire [BG_W-1:0] cfg_bg;
  output wire cfg_bg_set;
  output wire cfg_row_fast;
  output wire [PAUSE_W-1:0] cfg_pause;
  output wire [MODE_W-1:0] cfg_mode;
  output wire cfg_log_all;
  output wire cfg_applied;  // pulse, in the cycle of the CONFIG strobe it applies
  input wire [ERR_W-1:0] check_code;
  output wire [STATE_W-1:0] state;
  output wire run_active;  // CHECK .. ABORT (ALGO writes refused)
  output wire pass;
  output wire run_start;
  output wire check_fail;
  output wire run_done;
  output wire run_abort;
  output wire [PROGRESS_W-1:0] progress;
  // algorithm store (alb_mbist_algo)
  output wire [ELEM_IDX_W-1:0] elem_idx;
  input wire [ELEM_W-1:0] cur_elem;
  input wire cur_last;
  input wire [ELEM_W-1:0] next_elem;
  input wire [ELEM_IDX_W-1:0] next_idx;
  input wire next_last;
  // op bus, registered
  output wire op_valid;
  output wire op_write;
  output wire op_data;
  output wire [CNT_W-1:0] op_count;
  output wire [BG_W-1:0] op_bg;
  output wire [ELEM_IDX_W-1:0] op_elem;
  output wire [OP_IDX_W-1:0] op_idx;
  output wire op_pass;
  output wire op_cancel;  // high through ABORT
  output wire [NUM_MEMS-1:0] test_en;
  output wire [NUM_MEMS-1:0] repair_off;
  output wire mbist_active;
  input wire [2*NUM_MEMS-1:0] credit_ret;  // collar n at [2n+1:2n], 0..2 this cycle
  input wire [NUM_MEMS-1:0] collar_busy;
  input wire log_busy;

  // ---------------------------------------------------------------- local sizes and steps
  localparam integer OPF_W = 2;  // one op of an element: write bit, data bit
  localparam integer CRET_W = 2;  // credits one collar returns in a cycle
  localparam integer READ_LAT_MAX = 2;
  localparam integer STEP_W = 4;

  localparam [31:0] DRAIN_WAIT_32 = PIPE_BASE + READ_LAT_MAX + 2;
  localparam [31:0] FIFO_DEPTH_32 = FIFO_DEPTH;
  localparam [STEP_W-1:0] CHECK_DECIDE = 2;  // check_code taken 3 cycles after the RUN strobe
  // A fail of the last op is in a FIFO and seen through the busy registers by this step.
  localparam [STEP_W-1:0] DRAIN_WAIT = DRAIN_WAIT_32[STEP_W-1:0];
  localparam [STEP_W-1:0] ABORT_LAST = 2;  // mbist_active is low in the last ABORT cycle
  localparam [CREDIT_W-1:0] CREDIT_FULL = FIFO_DEPTH_32[CREDIT_W-1:0];
  localparam [CNT_W-1:0] COUNT_ONE = 1;
  localparam [PAUSE_CNT_W-1:0] PAUSE_CNT_ONE = 1;
  localparam [PROGRESS_W-1:0] PROGRESS_MAX = {PROGRESS_W{1'b1}};

  // ---------------------------------------------------------------- CONFIG register (the run's copy)
  reg [ALGO_W-1:0] cfg_algo_reg;
  reg [NUM_MEMS-1:0] cfg_mem_en_reg;
  reg [BG_W-1:0] cfg_bg_reg;
  reg cfg_bg_set_reg;
  reg cfg_row_fast_reg;
  reg [PAUSE_W-1:0] cfg_pause_reg;
  reg [MODE_W-1:0] cfg_mode_reg;
  reg cfg_log_all_reg;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  wire idle_or_done = (state_reg == ST_IDLE) | (state_reg == ST_DONE);
  wire cfg_load = wr_config & idle_or_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_algo_reg <= {ALGO_W{1'b0}};
      cfg_mem_en_reg <= {NUM_MEMS{1'b0}};
      cfg_bg_reg <= {BG_W{1'b0}};
      cfg_bg_set_reg <= 1'b0;
      cfg_row_fast_reg <= 1'b0;
      cfg_pause_reg <= {PAUSE_W{1'b0}};
      cfg_mode_reg <= {MODE_W{1'b0}};
      cfg_log_all_reg <= 1'b0;
    end else if (cfg_load) begin
      cfg_algo_reg <= wr_payload[CFG_ALGO_LSB+:ALGO_W];
      cfg_mem_en_reg <= wr_payload[CFG_MEM_EN_LSB+:NUM_MEMS];
      cfg_bg_reg <= wr_payload[CFG_BG_LSB+:BG_W];
      cfg_bg_set_reg <= wr_payload[CFG_BG_SET_BIT];
      cfg_row_fast_reg <= wr_payload[CFG_ROW_FAST_BIT];
      cfg_pause_reg <= wr_payload[CFG_PAUSE_LSB+:PAUSE_W];
      cfg_mode_reg <= wr_payload[CFG_MODE_LSB+:MODE_W];
      cfg_log_all_reg <= wr_payload[CFG_LOG_ALL_BIT];
    end
  end

  // ---------------------------------------------------------------- per-SRAM constants
  reg [CNT_W-1:0] count_reg;

  wire [NUM_MEMS*CNT_W-1:0] mem_word_mask;  // words - 1
  wire [NUM_MEMS*BG_W-1:0] mem_bg_top;  // highest b_k code of the SRAM's width, log2(W)
  wire [NUM_MEMS-1:0] count_in_mem;  // the current count is below the SRAM's word count

  genvar k;
  generate
    for (k = 0; k < NUM_MEMS; k = k + 1) begin : g_mem
      localparam [GEOM_W-1:0] MEM_A = MEM_ADDR_W[GEOM_W*k+:GEOM_W];
      localparam [GEOM_W-1:0] MEM_W = MEM_DATA_W[GEOM_W*k+:GEOM_W];
      localparam [31:0] WORD_MASK_32 = (32'd1 << MEM_A) - 32'd1;
      localparam [31:0] BG_TOP_32 = $clog2(MEM_W);
      localparam [CNT_W-1:0] WORD_MASK = WORD_MASK_32[CNT_W-1:0];
      assign mem_word_mask[k*CNT_W+:CNT_W] = WORD_MASK;
      assign mem_bg_top[k*BG_W+:BG_W] = BG_TOP_32[BG_W-1:0];
      assign count_in_mem[k] = ((count_reg & ~WORD_MASK) == {CNT_W{1'b0}});
    end
  endgenerate

  // ---------------------------------------------------------------- run constants
  // Registered from the CONFIG register, which is static from RUN on; CHECK outlasts their lag.
  reg [CNT_W-1:0] cnt_last_reg;  // N - 1, N the largest enabled SRAM's word count
  reg [CNT_W-1:0] cnt_pen_reg;  // N - 2: an up count here steps to the last
  reg cnt_single_reg;  // N = 1
  reg [BG_W-1:0] bg_top_reg;  // log2 of the widest enabled SRAM: the set's last b_k

  reg [CNT_W-1:0] cnt_last_now;
  reg [BG_W-1:0] bg_top_now;
  integer m;

  always @* begin
    cnt_last_now = {CNT_W{1'b0}};
    bg_top_now   = {BG_W{1'b0}};
    for (m = 0; m < NUM_MEMS; m = m + 1) begin
      if (cfg_mem_en_reg[m]) begin
        cnt_last_now = cnt_last_now | mem_word_mask[m*CNT_W+:CNT_W];  // masks 2^a - 1 nest
        if (mem_bg_top[m*BG_W+:BG_W] > bg_top_now) begin
          bg_top_now = mem_bg_top[m*BG_W+:BG_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_last_reg <= {CNT_W{1'b0}};
      cnt_pen_reg <= {CNT_W{1'b0}};
      cnt_single_reg <= 1'b0;
      bg_top_reg <= {BG_W{1'b0}};
    end else begin
      cnt_last_reg <= cnt_last_now;
      cnt_pen_reg <= cnt_last_now - 1'b1;
      cnt_single_reg <= (cnt_last_now == {CNT_W{1'b0}});
      bg_top_reg <= bg_top_now;
    end
  end

  // ---------------------------------------------------------------- commands
  wire [CTL_LEN-1:0] ctl = wr_payload[CTL_LEN-1:0];
  wire ctl_single = (ctl != {CTL_LEN{1'b0}}) & ((ctl & (ctl - 1'b1)) == {CTL_LEN{1'b0}});
  wire run_cmd = wr_control & ctl_single & ctl[CTL_RUN_BIT];
  wire stop_cmd = wr_control & ctl_single & ctl[CTL_STOP_BIT];
  wire clear_cmd = wr_control & ctl_single & ctl[CTL_CLEAR_BIT];  // APPLY: nothing to apply yet
  wire stoppable = (state_reg == ST_CHECK) | (state_reg == ST_TEST) | (state_reg == ST_DRAIN) |
      (state_reg == ST_APPLY) | (state_reg == ST_VERIFY);

  // ---------------------------------------------------------------- run position
  // The position is the op issued next: background, element, count, op. The "last" flags are
  // set a cycle ahead, so each cycle's step needs no compare against the loop ends.
  reg [STEP_W-1:0] step_reg;  // CHECK, DRAIN and ABORT cycle
  reg [STEP_W-1:0] step_next;
  reg [BG_W-1:0] bg_reg;
  reg [BG_W-1:0] bg_next;
  reg [ELEM_IDX_W-1:0] elem_idx_reg;
  reg [ELEM_IDX_W-1:0] elem_idx_next;
  reg [ELEM_W-1:0] elem_reg;  // the current element
  reg [ELEM_W-1:0] elem_next;
  reg elem_last_reg;  // it is the algorithm's last element
  reg elem_last_next;
  reg [CNT_W-1:0] count_next;
  reg last_count_reg;
  reg last_count_next;
  reg [OP_IDX_W-1:0] op_idx_reg;
  reg [OP_IDX_W-1:0] op_idx_next;
  reg last_op_reg;
  reg last_op_next;
  reg [PAUSE_CNT_W-1:0] pause_cnt_reg;  // pause cycles left after this one
  reg [PAUSE_CNT_W-1:0] pause_cnt_next;
  reg pause_last_reg;
  reg pause_last_next;
  reg pass_reg;
  reg pass_next;
  reg [PROGRESS_W-1:0] progress_reg;
  reg [PROGRESS_W-1:0] progress_next;

  reg run_start_next;
  reg check_fail_next;
  reg run_done_next;
  reg abort_next;
  reg issue;  // the op register takes the op at the position
  reg elem_done;  // the current element's last op issues, or its last pause cycle passes
  reg enter_elem;  // the position moves to the start of an element
  reg enter_first;  // ... element 0 of a pass, else the algorithm's next element
  reg [ELEM_W-1:0] entry_elem;
  reg [PAUSE_W-1:0] entry_p;
  integer b;

  wire elem_pause = elem_reg[ELEM_PAUSE_BIT];
  wire elem_down = elem_reg[ELEM_DOWN_BIT];
  wire [OP_IDX_W-1:0] elem_last_op = elem_reg[ELEM_NOPS_LSB+:OP_IDX_W];
  reg [OPF_W-1:0] cur_op;  // op op_idx_reg of the element
  integer j;

  always @* begin
    cur_op = elem_reg[ELEM_OPS_LSB+:OPF_W];
    for (j = 1; j < MAX_OPS; j = j + 1) begin
      if (op_idx_reg == j[OP_IDX_W-1:0]) begin
        cur_op = elem_reg[ELEM_OPS_LSB+OPF_W*j+:OPF_W];
      end
    end
  end

  wire bg_last = ~cfg_bg_set_reg | (bg_reg == BG_CHECKER);
  wire [BG_W-1:0] bg_following = (bg_reg == bg_top_reg) ? BG_CHECKER : bg_reg + 1'b1;

  // Credits: issue stops while any enabled collar has none (log mode all).
  reg [NUM_MEMS-1:0] credit_zero_reg;
  wire stall = cfg_log_all_reg & |(cfg_mem_en_reg & credit_zero_reg);

  reg [NUM_MEMS-1:0] collar_busy_reg;  // registered: a collar may sit across the die
  reg log_busy_reg;
  wire drain_busy = |collar_busy_reg | log_busy_reg;

  always @* begin
    state_next = state_reg;
    step_next = step_reg;
    bg_next = bg_reg;
    elem_idx_next = elem_idx_reg;
    elem_next = elem_reg;
    elem_last_next = elem_last_reg;
    count_next = count_reg;
    last_count_next = last_count_reg;
    op_idx_next = op_idx_reg;
    last_op_next = last_op_reg;
    pause_cnt_next = pause_cnt_reg;
    pause_last_next = pause_last_reg;
    pass_next = pass_reg;
    progress_next = progress_reg;
    run_start_next = 1'b0;
    check_fail_next = 1'b0;
    run_done_next = 1'b0;
    abort_next = 1'b0;
    issue = 1'b0;
    elem_done = 1'b0;
    enter_elem = 1'b0;
    enter_first = 1'b0;

    if (stop_cmd && stoppable) begin
      state_next = ST_ABORT;
      step_next  = {STEP_W{1'b0}};
      abort_next = 1'b1;
    end else begin
      case (state_reg)
        ST_IDLE, ST_DONE: begin
          if (clear_cmd) begin
            state_next = ST_IDLE;
          end else if (run_cmd) begin
            state_next = ST_CHECK;
            step_next = {STEP_W{1'b0}};
            run_start_next = 1'b1;
            pass_next = PASS_TEST;
            progress_next = {PROGRESS_W{1'b0}};
            elem_idx_next = {ELEM_IDX_W{1'b0}};
            bg_next = cfg_bg_set_reg ? {BG_W{1'b0}} : cfg_bg_reg;
          end
        end

        ST_CHECK: begin
          if (step_reg == CHECK_DECIDE) begin
            if (check_code != ERR_NONE) begin
              state_next = ST_DONE;
              check_fail_next = 1'b1;
            end else begin
              state_next  = ST_TEST;
              enter_elem  = 1'b1;
              enter_first = 1'b1;
            end
          end else begin
            step_next = step_reg + 1'b1;
          end
        end

        ST_TEST: begin
          if (elem_pause) begin
            if (pause_last_reg) begin
              elem_done = 1'b1;
            end else begin
              pause_cnt_next  = pause_cnt_reg - 1'b1;
              pause_last_next = (pause_cnt_reg == PAUSE_CNT_ONE);
            end
          end else if (!stall) begin
            issue = 1'b1;
            if (!last_op_reg) begin
              op_idx_next  = op_idx_reg + 1'b1;
              last_op_next = ((op_idx_reg + 1'b1) == elem_last_op);
            end else if (!last_count_reg) begin
              op_idx_next = {OP_IDX_W{1'b0}};
              last_op_next = (elem_last_op == {OP_IDX_W{1'b0}});
              count_next = elem_down ? count_reg - 1'b1 : count_reg + 1'b1;
              last_count_next = (count_reg == (elem_down ? COUNT_ONE : cnt_pen_reg));
            end else begin
              elem_done = 1'b1;
            end
          end
          if (elem_done) begin
            progress_next = (progress_reg == PROGRESS_MAX) ? progress_reg : progress_reg + 1'b1;
            if (elem_last_reg && bg_last) begin
              state_next = ST_DRAIN;
              step_next  = {STEP_W{1'b0}};
            end else begin
              enter_elem = 1'b1;
              if (elem_last_reg) begin
                bg_next = bg_following;
              end
            end
          end
        end

        ST_DRAIN: begin
          if (step_reg != DRAIN_WAIT) begin
            step_next = step_reg + 1'b1;
          end else if (!drain_busy) begin
            state_next = ST_DONE;
            run_done_next = 1'b1;
          end
        end

        ST_ABORT: begin
          if (step_reg == ABORT_LAST) begin
            state_next = ST_IDLE;
          end else begin
            step_next = step_reg + 1'b1;
          end
        end

        default: begin  // APPLY and VERIFY come with the REPAIR mode
          state_next = ST_IDLE;
        end
      endcase
    end

    // Element entry: its first op, count and pause length.
    entry_elem = enter_first ? cur_elem : next_elem;
    entry_p = entry_elem[ELEM_P_LSB+:PAUSE_W];
    if (enter_elem) begin
      elem_next = entry_elem;
      elem_idx_next = enter_first ? elem_idx_reg : next_idx;
      elem_last_next = enter_first ? cur_last : next_last;
      count_next = entry_elem[ELEM_DOWN_BIT] ? cnt_last_reg : {CNT_W{1'b0}};
      last_count_next = cnt_single_reg;
      op_idx_next = {OP_IDX_W{1'b0}};
      last_op_next = (entry_elem[ELEM_NOPS_LSB+:OP_IDX_W] == {OP_IDX_W{1'b0}});
      for (b = 0; b < PAUSE_CNT_W; b = b + 1) begin
        pause_cnt_next[b] = (b < entry_p);  // 2^p - 1
      end
      pause_last_next = (entry_p == {PAUSE_W{1'b0}});
    end
  end

  // ---------------------------------------------------------------- credits
  reg [NUM_MEMS*CREDIT_W-1:0] credit_reg;
  reg [NUM_MEMS*CREDIT_W-1:0] credit_next;
  reg [NUM_MEMS-1:0] credit_zero_next;
  reg [CREDIT_W-1:0] credit_one;
  reg credit_take;
  integer c;
  wire issue_read = issue & ~cur_op[OPF_WRITE_BIT];

  always @* begin
    for (c = 0; c < NUM_MEMS; c = c + 1) begin
      // A read the collar performs takes one; log mode first takes none and ignores returns.
      credit_take = cfg_log_all_reg & issue_read & cfg_mem_en_reg[c] & count_in_mem[c];
      if (run_start_next) begin
        credit_one = CREDIT_FULL;
      end else if (cfg_log_all_reg) begin
        credit_one = credit_reg[c*CREDIT_W+:CREDIT_W] +
            {{(CREDIT_W - CRET_W) {1'b0}}, credit_ret[c*CRET_W+:CRET_W]} -
            {{(CREDIT_W - 1) {1'b0}}, credit_take};
      end else begin
        credit_one = credit_reg[c*CREDIT_W+:CREDIT_W];
      end
      credit_next[c*CREDIT_W+:CREDIT_W] = credit_one;
      credit_zero_next[c] = (credit_one == {CREDIT_W{1'b0}});
    end
  end

  // ---------------------------------------------------------------- test mode and outputs
  wire test_mode_next = (state_next == ST_TEST) | (state_next == ST_DRAIN) |
      (state_next == ST_APPLY) | (state_next == ST_VERIFY);
  wire analysis_mode = (cfg_mode_reg == MODE_ANALYZE) | (cfg_mode_reg == MODE_REPAIR);
  wire repair_off_next = analysis_mode & (pass_next == PASS_TEST) &
      ((state_next == ST_TEST) | (state_next == ST_DRAIN));

  reg [NUM_MEMS-1:0] test_en_reg;
  reg test_en_d1_reg;  // the collars' test-mode flops: one cycle behind test_en
  reg [NUM_MEMS-1:0] repair_off_reg;
  reg mbist_active_reg;
  reg run_active_reg;
  reg run_start_reg;
  reg check_fail_reg;
  reg run_done_reg;
  reg abort_reg;
  reg op_cancel_reg;
  reg op_valid_reg;

  wire [NUM_MEMS-1:0] test_en_next = test_mode_next ? cfg_mem_en_reg : {NUM_MEMS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      step_reg <= {STEP_W{1'b0}};
      bg_reg <= {BG_W{1'b0}};
      elem_idx_reg <= {ELEM_IDX_W{1'b0}};
      elem_reg <= {ELEM_W{1'b0}};
      elem_last_reg <= 1'b0;
      count_reg <= {CNT_W{1'b0}};
      last_count_reg <= 1'b0;
      op_idx_reg <= {OP_IDX_W{1'b0}};
      last_op_reg <= 1'b0;
      pause_cnt_reg <= {PAUSE_CNT_W{1'b0}};
      pause_last_reg <= 1'b0;
      pass_reg <= PASS_TEST;
      progress_reg <= {PROGRESS_W{1'b0}};
      credit_reg <= {NUM_MEMS{CREDIT_FULL}};
      credit_zero_reg <= {NUM_MEMS{1'b0}};
      collar_busy_reg <= {NUM_MEMS{1'b0}};
      log_busy_reg <= 1'b0;
      test_en_reg <= {NUM_MEMS{1'b0}};
      test_en_d1_reg <= 1'b0;
      repair_off_reg <= {NUM_MEMS{1'b0}};
      mbist_active_reg <= 1'b0;
      run_active_reg <= 1'b0;
      run_start_reg <= 1'b0;
      check_fail_reg <= 1'b0;
      run_done_reg <= 1'b0;
      abort_reg <= 1'b0;
      op_cancel_reg <= 1'b0;
      op_valid_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      step_reg <= step_next;
      bg_reg <= bg_next;
      elem_idx_reg <= elem_idx_next;
      elem_reg <= elem_next;
      elem_last_reg <= elem_last_next;
      count_reg <= count_next;
      last_count_reg <= last_count_next;
      op_idx_reg <= op_idx_next;
      last_op_reg <= last_op_next;
      pause_cnt_reg <= pause_cnt_next;
      pause_last_reg <= pause_last_next;
      pass_reg <= pass_next;
      progress_reg <= progress_next;
      credit_reg <= credit_next;
      credit_zero_reg <= credit_zero_next;
      collar_busy_reg <= collar_busy;
      log_busy_reg <= log_busy;
      test_en_reg <= test_en_next;
      test_en_d1_reg <= |test_en_reg;
      repair_off_reg <= repair_off_next ? cfg_mem_en_reg : {NUM_MEMS{1'b0}};
      // Rises with the first request, falls a cycle after the last collar leaves test mode.
      mbist_active_reg <= |test_en_next | |test_en_reg | test_en_d1_reg;
      run_active_reg <= (state_next != ST_IDLE) & (state_next != ST_DONE);
      run_start_reg <= run_start_next;
      check_fail_reg <= check_fail_next;
      run_done_reg <= run_done_next;
      abort_reg <= abort_next;
      op_cancel_reg <= (state_next == ST_ABORT);
      op_valid_reg <= issue;
    end
  end

  // Op bus data: qualified by op_valid, no reset.
  reg op_write_reg;
  reg op_data_reg;
  reg [CNT_W-1:0] op_count_reg;
  reg [BG_W-1:0] op_bg_reg;
  reg [ELEM_IDX_W-1:0] op_elem_reg;
  reg [OP_IDX_W-1:0] op_idx_out_reg;
  reg op_pass_reg;

  always @(posedge clk) begin
    if (issue) begin
      op_write_reg <= cur_op[OPF_WRITE_BIT];
      op_data_reg <= cur_op[OPF_DATA_BIT];
      op_count_reg <= count_reg;
      op_bg_reg <= bg_reg;
      op_elem_reg <= elem_idx_reg;
      op_idx_out_reg <= op_idx_reg;
      op_pass_reg <= pass_reg;
    end
  end

  // ---------------------------------------------------------------- output wiring
  assign cfg_algo = cfg_algo_reg;
  assign cfg_mem_en = cfg_mem_en_reg;
  assign cfg_bg = cfg_bg_reg;
  assign cfg_bg_set = cfg_bg_set_reg;
  assign cfg_row_fast = cfg_row_fast_reg;
  assign cfg_pause = cfg_pause_reg;
  assign cfg_mode = cfg_mode_reg;
  assign cfg_log_all = cfg_log_all_reg;
  assign cfg_applied = cfg_load;
  assign state = state_reg;
  assign run_active = run_active_reg;
  assign pass = pass_reg;
  assign run_start = run_start_reg;
  assign check_fail = check_fail_reg;
  assign run_done = run_done_reg;
  assign run_abort = abort_reg;
  assign progress = progress_reg;
  assign elem_idx = elem_idx_reg;
  assign op_valid = op_valid_reg;
  assign op_write = op_write_reg;
  assign op_data = op_data_reg;
  assign op_count = op_count_reg;
  assign op_bg = op_bg_reg;
  assign op_elem = op_elem_reg;
  assign op_idx = op_idx_out_reg;
  assign op_pass = op_pass_reg;
  assign op_cancel = op_cancel_reg;
  assign test_en = test_en_reg;
  assign repair_off = repair_off_reg;
  assign mbist_active = mbist_active_reg;

endmodule
