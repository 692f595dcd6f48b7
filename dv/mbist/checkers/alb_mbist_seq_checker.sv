// Checker of alb_mbist_seq on its ports and the user table, bound in alb_mbist: credits in log mode
// all, op issue with no bubble but the pauses in log mode first, test-mode requests that change
// only between runs, the abort bound and quiet outputs in reset.

module alb_mbist_seq_checker #(
    parameter integer NUM_MEMS = 4,
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32,
    parameter integer ROW_W = 9,
    parameter integer SPARE_ROWS_MAX = 2,
    parameter integer SPARE_IOS_MAX = 1,
    parameter integer USER_ELEMENTS = 16,
    parameter integer FAIL_LOG_DEPTH = 16,
    parameter [8*NUM_MEMS-1:0] MEM_ADDR_W = {8'd8, 8'd10, 8'd12, 8'd12}
) (
    clk,
    rst_n,
    wr_control,
    wr_payload,
    cfg_algo,
    cfg_mem_en,
    cfg_pause,
    cfg_log_all,
    state,
    run_start,
    run_abort,
    op_valid,
    op_write,
    op_count,
    op_bg,
    op_elem,
    op_cancel,
    test_en,
    mbist_active,
    credit_ret,
    user_table,
    user_len
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  localparam integer USER_LEN_W = USER_IDX_W + 1;  // n = 0 .. USER_ELEMENTS

  input wire clk;
  input wire rst_n;
  input wire wr_control;
  input wire [PAYLOAD_W-1:0] wr_payload;
  input wire [ALGO_W-1:0] cfg_algo;
  input wire [NUM_MEMS-1:0] cfg_mem_en;
  input wire [PAUSE_W-1:0] cfg_pause;
  input wire cfg_log_all;
  input wire [STATE_W-1:0] state;
  input wire run_start;
  input wire run_abort;
  input wire op_valid;
  input wire op_write;
  input wire [CNT_W-1:0] op_count;
  input wire [BG_W-1:0] op_bg;
  input wire [ELEM_IDX_W-1:0] op_elem;
  input wire op_cancel;
  input wire [NUM_MEMS-1:0] test_en;
  input wire mbist_active;
  input wire [2*NUM_MEMS-1:0] credit_ret;
  // alb_mbist_algo's user table (entry i at [ELEM_W*i +: ELEM_W]) and its length n
  input wire [USER_ELEMENTS*ELEM_W-1:0] user_table;
  input wire [USER_LEN_W-1:0] user_len;

  localparam integer CREDIT_CNT_W = 8;  // room below 0 and above FIFO_DEPTH for the checks

  wire issuing = (state == ST_TEST) || (state == ST_VERIFY);
  wire stoppable = (state >= ST_CHECK) && (state <= ST_VERIFY);
  wire stop_strobe = wr_control && (wr_payload[CTL_LEN-1:0] == (1 << CTL_STOP_BIT)) && stoppable;

  // ---------------------------------------------------------------- credits (log mode all)
  // Credits as the ports show them: FIFO_DEPTH at RUN; an issued read the collar will perform
  // (SRAM enabled, count below its size) takes one in the cycle it is on the bus; returns add
  // from the next cycle. Never below 0, never above FIFO_DEPTH.
  genvar k;
  generate
    for (k = 0; k < NUM_MEMS; k = k + 1) begin : g_credit
      localparam integer WORDS_LOG2 = MEM_ADDR_W[8*k+:8];
      wire takes = op_valid && !op_write && cfg_mem_en[k] && ((op_count >> WORDS_LOG2) == 0);
      reg signed [CREDIT_CNT_W-1:0] credits = FIFO_DEPTH;
      wire signed [CREDIT_CNT_W-1:0] credits_now = credits - (takes ? 1 : 0);

      always @(posedge clk) begin
        if (!rst_n || run_start) begin
          credits <= FIFO_DEPTH;
        end else begin
          credits <= credits_now + credit_ret[2*k+:2];
        end
      end

      a_credit_not_negative :
      assert property (@(posedge clk) disable iff (!rst_n || run_start || !cfg_log_all)
          credits_now >= 0);

      a_credit_not_above_depth :
      assert property (@(posedge clk) disable iff (!rst_n || run_start || !cfg_log_all)
          credits_now <= FIFO_DEPTH);
    end
  endgenerate

  // ---------------------------------------------------------------- op issue with no bubble
  // In log mode first, from the pass's first op on, each op follows the one before it with no idle
  // cycle but 2^p for every pause element the sequencer passes between their two elements ("Op
  // issue"): those after the last op's element and before this op's, and, when the background
  // changes between the two, on to the algorithm's end and on from element 0 ("Each background
  // runs the whole algorithm"). USER's pause elements are the user table's, Retention's are its
  // elements 1 and 3 with p = CONFIG.pause, and the other algorithms have none.
  localparam integer RETENTION_PAUSE_1 = 1;
  localparam integer RETENTION_PAUSE_2 = 3;

  logic bus_in_pass = 1'b0;  // the op bus is registered: it shows a pass's ops a cycle late
  integer gap = 0;  // idle cycles since the last op
  logic issued = 1'b0;  // the pass has issued an op
  reg [ELEM_IDX_W-1:0] last_elem;  // element and background of the last op
  reg [BG_W-1:0] last_bg;
  wire op_follows = bus_in_pass && op_valid && issued;
  wire bg_changes = (op_bg != last_bg);

  always @(posedge clk) bus_in_pass <= rst_n && issuing;

  always @(posedge clk) begin
    if (!rst_n || run_start || !bus_in_pass) begin
      gap <= 0;
      issued <= 1'b0;
    end else if (op_valid) begin
      gap <= 0;
      issued <= 1'b1;
      last_elem <= op_elem;
      last_bg <= op_bg;
    end else if (issued) begin
      gap <= gap + 1;
    end
  end

  // Element i lies between the last op's element and this op's, in the order they run.
  function automatic logic passed(input integer i, input integer from, input integer to,
                                  input logic wrap);
    passed = wrap ? ((i > from) || (i < to)) : ((i > from) && (i < to));
  endfunction

  integer pause_cycles;  // idle cycles the pause elements passed between the two ops take
  logic   user_pause;

  always @* begin
    pause_cycles = 0;
    if (cfg_algo == ALGO_USER) begin
      for (int i = 0; i < USER_ELEMENTS; i++) begin
        user_pause = (i < user_len) && user_table[ELEM_W*i+ELEM_PAUSE_BIT];
        if (user_pause && passed(i, last_elem, op_elem, bg_changes)) begin
          pause_cycles += 1 << user_table[ELEM_W*i+ELEM_P_LSB+:PAUSE_W];
        end
      end
    end else if (cfg_algo == ALGO_RETENTION) begin
      if (passed(RETENTION_PAUSE_1, last_elem, op_elem, bg_changes)) pause_cycles += 1 << cfg_pause;
      if (passed(RETENTION_PAUSE_2, last_elem, op_elem, bg_changes)) pause_cycles += 1 << cfg_pause;
    end
  end

  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_log_all)
      op_follows |-> (gap == pause_cycles));

  // ---------------------------------------------------------------- test-mode requests
  // test_en rises as the run leaves CHECK for op issue, before any op, and falls only into
  // DONE, ABORT or IDLE; it is the enable mask or nothing.
  a_test_en_changes_between_runs :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      test_en
  ) |-> (($past(
      state
  ) == ST_CHECK) && (state == ST_TEST) && ($past(
      test_en
  ) == '0)) || (state == ST_DONE) || (state == ST_ABORT) || (state == ST_IDLE));

  a_test_en_is_mask :
  assert property (@(posedge clk) disable iff (!rst_n) (test_en == '0) || (test_en == cfg_mem_en));

  a_test_en_low_outside_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == ST_IDLE) || (state == ST_DONE) || (state == ST_CHECK) |-> (test_en == '0));

  // mbist_active rises with the first collar's test-mode request and falls one cycle after the
  // last collar's test mode drops. A collar's test-mode flop takes test_en a cycle behind it and
  // clears with rst_n, as mbist_active does, so a reset ends both at once.
  logic collar_test_mode = 1'b0;  // some collar is in test mode
  logic collar_test_mode_before = 1'b0;  // ... was at the previous edge, and no reset since
  always @(posedge clk) begin
    collar_test_mode <= rst_n && (test_en != '0);
    collar_test_mode_before <= rst_n && collar_test_mode;
  end

  a_active_covers_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (test_en != '0) || collar_test_mode |-> mbist_active);

  a_active_only_near_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbist_active |-> (test_en != '0) || collar_test_mode || collar_test_mode_before);

  a_op_only_in_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> (test_en != '0));

  // ---------------------------------------------------------------- abort
  logic   abort_pending = 1'b0;  // STOP strobe seen, the abort bound not yet run out
  integer abort_age = 0;  // cycles since the STOP strobe

  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      abort_pending <= 1'b0;
      abort_age <= 0;
    end else if (stop_strobe) begin
      abort_pending <= 1'b1;
      abort_age <= 1;
    end else if (abort_pending) begin
      abort_age <= abort_age + 1;
    end
  end

  a_stop_enters_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_strobe |=> (state == ST_ABORT) && op_cancel);

  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n || run_start)
      abort_pending && (abort_age >= ABORT_CYCLES_MAX) |->
      (state == ST_IDLE) && !op_valid && (test_en == '0));

  a_abort_released :
  assert property (@(posedge clk) disable iff (!rst_n || run_start)
      abort_pending && (abort_age > ABORT_CYCLES_MAX) |-> !mbist_active);

  a_no_op_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n || run_start)
      abort_pending && (abort_age >= 2) |-> !op_valid);

  a_stop_ignored_outside_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_control && wr_payload[CTL_STOP_BIT] && ((state == ST_IDLE) || (state == ST_DONE)) |=>
      !run_abort);

  // ---------------------------------------------------------------- reset
  logic rst_seen = 1'b0;  // rst_n was low at the previous edge
  always @(posedge clk) rst_seen <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk)
      rst_seen |-> (state == ST_IDLE) && !op_valid && (test_en == '0) && !mbist_active);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state <= ST_ABORT);

  // ---------------------------------------------------------------- cover points
  c_stop_in_test :
  cover property (@(posedge clk) disable iff (!rst_n) stop_strobe && (state == ST_TEST));

  c_stop_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) stop_strobe && (state == ST_DRAIN));

  c_pause_gap :
  cover property (@(posedge clk) disable iff (!rst_n) op_follows && (gap > 0));

  c_pause_gap_across_background :
  cover property (@(posedge clk) disable iff (!rst_n) op_follows && (gap > 0) && bg_changes);

endmodule
