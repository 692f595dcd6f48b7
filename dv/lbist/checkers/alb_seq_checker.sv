// Bound checker of alb_seq: scan-enable timing around clock-enable pulses, launch/capture pairs
// and domain order, the abort bound, and quiet outputs in reset and while lbist_active is low.

module alb_seq_checker #(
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
    wr_config,
    wr_control,
    wr_payload,
    state,
    run_active,
    run_abort,
    shift_pulse,
    pattern_shift,
    misr_step,
    scan_en,
    clk_en,
    lbist_active
);

  `include "alb_lbist_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire wr_config;
  input wire wr_control;
  input wire [PAYLOAD_W-1:0] wr_payload;
  input wire [STATE_W-1:0] state;
  input wire run_active;
  input wire run_abort;
  input wire shift_pulse;
  input wire pattern_shift;
  input wire misr_step;
  input wire scan_en;
  input wire [NUM_DOMAINS-1:0] clk_en;
  input wire lbist_active;

  localparam [NUM_DOMAINS-1:0] ALL_DOMAINS = {NUM_DOMAINS{1'b1}};

  wire any_pulse = |clk_en;
  wire in_capture = (state == ST_CAPTURE);
  // Launch or capture: a partial enable, or any enable in CAPTURE (with one domain the two look alike).
  wire lc_pulse = any_pulse && (in_capture || (clk_en != ALL_DOMAINS));

  // The settle field of the last applied CONFIG (the run's copy: CONFIG is not applied in a run).
  reg [SETTLE_W-1:0] cfg_settle = {SETTLE_W{1'b0}};
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_settle <= {SETTLE_W{1'b0}};
    end else if (wr_config && !run_active) begin
      cfg_settle <= wr_payload[CFG_SETTLE_LSB+:SETTLE_W];
    end
  end
  wire [2:0] settle_cycles = {1'b0, cfg_settle} + 3'd1;
  wire stoppable = (state >= ST_CHECK) && (state <= ST_COMPARE);
  wire stop_cmd = wr_control && wr_payload[CTL_STOP_BIT];
  wire stop_strobe = stop_cmd && stoppable;

  // ---------------------------------------------------------------- scan enable
  a_se_low_in_lc :
  assert property (@(posedge clk) disable iff (!rst_n) lc_pulse |-> !scan_en);

  a_se_high_in_shift :
  assert property (@(posedge clk) disable iff (!rst_n) shift_pulse |-> scan_en);

  // SE changes on a pulse-free edge at least s periods before the pulse's edge (Pattern timing):
  // sampled, the pulse cycle and the s - 1 cycles before it carry the same SE ...
  a_se_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_pulse |-> ((settle_cycles < 3'd2) || ($past(scan_en, 1) == scan_en)) &&
                    ((settle_cycles < 3'd3) || ($past(scan_en, 2) == scan_en)) &&
                    ((settle_cycles < 3'd4) || ($past(scan_en, 3) == scan_en)));

  // ... and the edge that ends a pulse cycle does not move SE.
  a_se_hold_after_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) any_pulse |=> $stable(scan_en));

  // ---------------------------------------------------------------- launch and capture
  // Pulses of each domain within the current CAPTURE state, not counting this cycle.
  reg [1:0] lc_count[NUM_DOMAINS];
  wire [NUM_DOMAINS-1:0] lc_idle;  // no pulse yet in this window
  wire [NUM_DOMAINS-1:0] lc_done;  // launch and capture both given
  wire [NUM_DOMAINS-1:0] lc_pair_now;  // pair complete, counting this cycle

  genvar d;
  generate
    for (d = 0; d < NUM_DOMAINS; d = d + 1) begin : g_domain
      always @(posedge clk) begin
        if (!rst_n || !in_capture) begin
          lc_count[d] <= 2'd0;
        end else if (clk_en[d] && (lc_count[d] != 2'd3)) begin
          lc_count[d] <= lc_count[d] + 2'd1;
        end
      end

      assign lc_idle[d] = (lc_count[d] == 2'd0);
      assign lc_done[d] = (lc_count[d] == 2'd2);
      assign lc_pair_now[d] = (lc_count[d] == 2'd2) ||
          ((lc_count[d] == 2'd1) && clk_en[d] && in_capture);

      wire lower_done;
      wire upper_idle;
      if (d == 0) begin : g_first
        assign lower_done = 1'b1;
      end else begin : g_lower
        assign lower_done = &lc_done[d-1:0];
      end
      if (d == NUM_DOMAINS - 1) begin : g_last
        assign upper_idle = 1'b1;
      end else begin : g_upper
        assign upper_idle = &lc_idle[NUM_DOMAINS-1:d+1];
      end

      // Launch, then capture in the next cycle, then nothing until the next pattern; a STOP in
      // the launch cycle drops the capture with every other enable (spec "Run sequence").
      a_capture_after_launch :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_capture && clk_en[d] && (lc_count[d] == 2'd0) |=>
          (in_capture && clk_en[d]) || (state == ST_ABORT));

      a_quiet_after_capture :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_capture && clk_en[d] && (lc_count[d] == 2'd1) |=> !clk_en[d]);

      a_one_pair_per_window :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_capture && clk_en[d] |-> (lc_count[d] < 2'd2));

      a_pair_before_shift :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_capture ##1 (state == ST_SHIFT) |-> $past(lc_pair_now[d]));

      a_domain_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_capture && clk_en[d] |-> lower_done && upper_idle);
    end
  endgenerate

  a_one_domain_outside_shift :
  assert property (@(posedge clk) disable iff (!rst_n) !shift_pulse |-> $onehot0(clk_en));

  a_shift_pulse_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_pulse == (!in_capture && (clk_en == ALL_DOMAINS)));

  a_misr_step_in_pattern_shift :
  assert property (@(posedge clk) disable iff (!rst_n) misr_step |-> pattern_shift);

  a_pattern_shift_in_shift_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pattern_shift |-> shift_pulse);

  // ---------------------------------------------------------------- abort
  reg abort_pending = 1'b0;  // STOP strobe seen, IDLE not yet reached
  reg [3:0] abort_age = 4'd0;  // cycles since the STOP strobe

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_pending <= 1'b0;
      abort_age <= 4'd0;
    end else if (stop_strobe) begin
      abort_pending <= 1'b1;
      abort_age <= 4'd1;
    end else if (abort_pending) begin
      abort_pending <= (state != ST_IDLE);
      abort_age <= (abort_age == 4'hF) ? abort_age : abort_age + 4'd1;
    end
  end

  a_stop_enters_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_strobe |=> run_abort && (state == ST_ABORT));

  a_abort_enables_off :
  assert property (@(posedge clk) disable iff (!rst_n) abort_pending |-> (clk_en == '0));

  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_pending && (state != ST_IDLE) |-> (abort_age < ABORT_CYCLES_MAX));

  a_stop_ignored_outside_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_cmd && ((state == ST_IDLE) || (state == ST_DONE)) |=> !run_abort);

  // ---------------------------------------------------------------- outputs, reset, state
  a_quiet_when_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lbist_active |-> (clk_en == '0) && !scan_en);

  reg rst_seen = 1'b0;  // rst_n was low at the previous edge
  always @(posedge clk) rst_seen <= !rst_n;

  a_reset_outputs_low :
  assert property (@(posedge clk)
      rst_seen |-> (clk_en == '0) && !scan_en && !lbist_active);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state <= ST_ABORT);

  // ---------------------------------------------------------------- cover points
  c_full_pattern :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_capture ##1 (state == ST_SHIFT) && $past(&lc_pair_now));

  c_abort_from_capture :
  cover property (@(posedge clk) disable iff (!rst_n) stop_strobe && in_capture);

  c_stop_in_done_ignored :
  cover property (@(posedge clk) disable iff (!rst_n)
      stop_cmd && (state == ST_DONE) ##1 (state == ST_DONE) && !run_abort);

endmodule
