// Cover points of the test plan and the design review, bound into alb_lbist; `make coverage`
// fails on any that no test reaches (doc/verification.rst, "Coverage").

module alb_cover #(
    parameter integer NUM_CHAINS = 32,
    parameter integer MAX_CHAIN_LEN = 1024,
    parameter integer PRPG_W = 64,
    parameter integer MISR_W = 64,
    parameter integer NUM_DOMAINS = 4,
    parameter integer MASK_ENTRIES = 32,
    parameter integer CKPT_DEPTH = 16,
    parameter integer PATTERN_W = 16
) (
    clk,
    rst_n,
    tck,
    trst_n,
    tlr,
    upd_accept,
    tap_shift_dr,
    tap_result,
    busy,
    wr_control,
    wr_payload,
    state,
    check_fail,
    check_err,
    err_code,
    err_phase,
    verdict,
    fail_final,
    misr_step,
    so_sample,
    mask_vec,
    scan_en,
    clk_en
);

  `include "alb_lbist_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire tck;
  input wire trst_n;
  input wire tlr;  // TAP in Test-Logic-Reset
  input wire upd_accept;
  input wire tap_shift_dr;  // TAP state machine in Shift-DR
  input wire [RESULT_W-1:0] tap_result;  // result field of the last update
  input wire busy;  // TCK side: a bundle is held
  input wire wr_control;
  input wire [PAYLOAD_W-1:0] wr_payload;
  input wire [STATE_W-1:0] state;
  input wire check_fail;
  input wire [ERR_W-1:0] check_err;
  input wire [ERR_W-1:0] err_code;
  input wire err_phase;
  input wire [VERDICT_W-1:0] verdict;
  input wire fail_final;
  input wire misr_step;
  input wire [NUM_CHAINS-1:0] so_sample;
  input wire [NUM_CHAINS-1:0] mask_vec;  // 1: chain masked in this unload
  input wire scan_en;
  input wire [NUM_DOMAINS-1:0] clk_en;

  localparam [7:0] TCK_STOP_CYCLES = 8'd200;  // 4 us without a TCK edge: stopped, not slow

  wire stop_cmd = wr_control && wr_payload[CTL_STOP_BIT];
  wire flush_err = (err_code >= ERR_STUCK0) && (err_code <= ERR_SHORT);

  // TAP covers count only once the TAP has left Test-Logic-Reset, the crossing's only after an
  // accepted update: before that both hold random power-up values.
  reg tlr_seen;
  reg tap_reset_done;
  reg accept_seen;
  initial begin
    tlr_seen = 1'b0;
    tap_reset_done = 1'b0;
    accept_seen = 1'b0;
  end
  always @(posedge tck) begin
    if (tlr) tlr_seen <= 1'b1;
    if (tlr_seen && !tlr) tap_reset_done <= 1'b1;
  end
  always @(posedge clk) begin
    if (upd_accept) accept_seen <= 1'b1;
  end

  // clk cycles since TCK last changed while a bundle is held
  reg tck_prev;
  reg [7:0] tck_still_cycles;
  always @(posedge clk) begin
    tck_prev <= tck;
    if (tck != tck_prev || !busy || !accept_seen) tck_still_cycles <= 8'd0;
    else if (tck_still_cycles != 8'd255) tck_still_cycles <= tck_still_cycles + 8'd1;
  end

  // ---------------------------------------------------------------- TAP and crossing
  c_trst_in_shift_dr : cover property (@(posedge clk) tap_reset_done && $fell(trst_n) && $past(tap_shift_dr));
  c_tck_stopped_in_transfer : cover property (@(posedge clk) tck_still_cycles == TCK_STOP_CYCLES);
  c_dropped_short : cover property (@(posedge tck) tap_reset_done && tap_result == RES_DROPPED_SHORT);

  // ---------------------------------------------------------------- CHECK
  c_check_error : cover property (@(posedge clk) disable iff (!rst_n) check_fail);
  c_zero_seed : cover property (@(posedge clk) disable iff (!rst_n) check_fail && check_err == ERR_ZERO_SEED);
  c_access_error : cover property (@(posedge clk) disable iff (!rst_n) check_fail && check_err == ERR_ACCESS);

  // ---------------------------------------------------------------- flush codes
  c_stuck0 : cover property (@(posedge clk) disable iff (!rst_n) err_code == ERR_STUCK0);
  c_stuck1 : cover property (@(posedge clk) disable iff (!rst_n) err_code == ERR_STUCK1);
  c_inverted : cover property (@(posedge clk) disable iff (!rst_n) err_code == ERR_INVERTED);
  c_long : cover property (@(posedge clk) disable iff (!rst_n) err_code == ERR_LONG);
  c_bad_sequence : cover property (@(posedge clk) disable iff (!rst_n) err_code == ERR_BAD_SEQUENCE);
  c_short : cover property (@(posedge clk) disable iff (!rst_n) err_code == ERR_SHORT);
  c_chain_broke_in_run : cover property (@(posedge clk) disable iff (!rst_n) flush_err && err_phase == ERR_PHASE_POST);

  // ---------------------------------------------------------------- STOP in each run state a JTAG update can reach
  c_stop_flush_pre : cover property (@(posedge clk) disable iff (!rst_n) stop_cmd && state == ST_FLUSH_PRE);
  c_stop_load : cover property (@(posedge clk) disable iff (!rst_n) stop_cmd && state == ST_LOAD);
  c_stop_capture : cover property (@(posedge clk) disable iff (!rst_n) stop_cmd && state == ST_CAPTURE);
  c_stop_shift : cover property (@(posedge clk) disable iff (!rst_n) stop_cmd && state == ST_SHIFT);
  c_stop_flush_post : cover property (@(posedge clk) disable iff (!rst_n) stop_cmd && state == ST_FLUSH_POST);
  c_stop_compare : cover property (@(posedge clk) disable iff (!rst_n) stop_cmd && state == ST_COMPARE);

  // ---------------------------------------------------------------- compaction and verdict
  c_masked_data_dropped : cover property (@(posedge clk) disable iff (!rst_n) misr_step && |(so_sample & mask_vec));
  c_fail_at_checkpoint : cover property (@(posedge clk) disable iff (!rst_n) verdict == VERDICT_FAIL && !fail_final);
  c_fail_at_final : cover property (@(posedge clk) disable iff (!rst_n) verdict == VERDICT_FAIL && fail_final);
  c_pass : cover property (@(posedge clk) disable iff (!rst_n) verdict == VERDICT_PASS);

  // ---------------------------------------------------------------- launch and capture pulse pair per domain (SE low)
  c_capture_d0 : cover property (@(posedge clk) disable iff (!rst_n) clk_en[0] && !scan_en ##1 clk_en[0] && !scan_en);
  generate
    if (NUM_DOMAINS > 1) begin : g_d1
      c_capture_d1 : cover property (@(posedge clk) disable iff (!rst_n) clk_en[1] && !scan_en ##1 clk_en[1] && !scan_en);
    end
    if (NUM_DOMAINS > 2) begin : g_d2
      c_capture_d2 : cover property (@(posedge clk) disable iff (!rst_n) clk_en[2] && !scan_en ##1 clk_en[2] && !scan_en);
    end
    if (NUM_DOMAINS > 3) begin : g_d3
      c_capture_d3 : cover property (@(posedge clk) disable iff (!rst_n) clk_en[3] && !scan_en ##1 clk_en[3] && !scan_en);
    end
  endgenerate

endmodule
