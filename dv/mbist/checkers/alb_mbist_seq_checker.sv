// Bound checker of alb_mbist_seq, on its ports: credits in log mode all, op issue with no bubble
// in log mode first, test-mode requests that change only between runs, the abort bound and
// quiet outputs in reset.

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
    op_elem,
    op_cancel,
    test_en,
    mbist_active,
    credit_ret
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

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
  input wire [ELEM_IDX_W-1:0] op_elem;
  input wire op_cancel;
  input wire [NUM_MEMS-1:0] test_en;
  input wire mbist_active;
  input wire [2*NUM_MEMS-1:0] credit_ret;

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
  // In log mode first, from the pass's first op on, a cycle without an op is a pause: the gap
  // is exactly 2^p (Retention: CONFIG.pause; USER: a power of two up to 2^PAUSE_MAX) and the
  // element changes across it. Other algorithms have no gap.
  integer gap = 0;
  logic issued = 1'b0;
  reg [ELEM_IDX_W-1:0] elem_before_gap;
  wire gap_ends = issuing && op_valid && issued && (gap > 0);

  always @(posedge clk) begin
    if (!rst_n || run_start || !issuing) begin
      gap <= 0;
      issued <= 1'b0;
    end else if (op_valid) begin
      gap <= 0;
      issued <= 1'b1;
      elem_before_gap <= op_elem;
    end else if (issued) begin
      gap <= gap + 1;
    end
  end

  wire pause_gap = (cfg_algo == ALGO_RETENTION) ? (gap == (1 << cfg_pause)) :
      (cfg_algo == ALGO_USER) ? ((gap & (gap - 1)) == 0) && (gap <= (1 << PAUSE_MAX)) : 1'b0;

  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_log_all)
      gap_ends |-> pause_gap && (op_elem != elem_before_gap));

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

  // mbist_active covers every collar's test-mode flop, one cycle behind test_en
  a_active_covers_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n) ((test_en != '0) || ($past(
      test_en
  ) != '0)) |-> mbist_active);

  a_active_only_near_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n) mbist_active |-> (test_en != '0) || ($past(
      test_en
  ) != '0) || ($past(
      test_en, 2
  ) != '0));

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
  cover property (@(posedge clk) disable iff (!rst_n) gap_ends);

endmodule
