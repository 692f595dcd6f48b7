// Bound checker of alb_xing: one strobe per request and whole bundles on the config path, busy
// over the whole handshake, a held holding register, and status copies only of new snapshots.

module alb_xing_checker #(
    parameter integer NUM_CHAINS = 32,
    parameter integer MAX_CHAIN_LEN = 1024,
    parameter integer PRPG_W = 64,
    parameter integer MISR_W = 64,
    parameter integer NUM_DOMAINS = 4,
    parameter integer MASK_ENTRIES = 16,
    parameter integer CKPT_DEPTH = 16,
    parameter integer PATTERN_W = 16
) (
    tck,
    tlr,
    upd_accept,
    upd_target,
    upd_payload,
    upd_lost_write,
    busy,
    tck_status_word,
    clk,
    rst_n,
    wr_config,
    wr_mask,
    wr_expect,
    wr_control,
    wr_diag,
    wr_payload,
    wr_lost_write,
    tap_reset,
    status_word,
    hold_target,
    hold_lost_write,
    hold_payload,
    s_req
);

  `include "alb_defs.vh"

  input wire tck;
  input wire tlr;
  input wire upd_accept;
  input wire [TGT_W-1:0] upd_target;
  input wire [PAYLOAD_W-1:0] upd_payload;
  input wire upd_lost_write;
  input wire busy;
  input wire [STATUS_WORD_W-1:0] tck_status_word;
  input wire clk;
  input wire rst_n;
  input wire wr_config;
  input wire wr_mask;
  input wire wr_expect;
  input wire wr_control;
  input wire wr_diag;
  input wire [PAYLOAD_W-1:0] wr_payload;
  input wire wr_lost_write;
  input wire tap_reset;
  input wire [STATUS_WORD_W-1:0] status_word;
  // internal: the holding register and the status request toggle
  input wire [TGT_W-1:0] hold_target;
  input wire hold_lost_write;
  input wire [PAYLOAD_W-1:0] hold_payload;
  input wire s_req;

  wire [4:0] strobes = {wr_diag, wr_control, wr_expect, wr_mask, wr_config};
  wire any_strobe = |strobes;

  // ---------------------------------------------------------------- requests issued, TCK side
  // A request is issued on the falling edge in Update-DR when accept is high and the TLR flag
  // was low at the preceding rising edge (specification, "The crossing").
  reg tlr_at_rise = 1'b1;
  reg [31:0] issued_count = 0;
  reg [31:0] issued_epoch = 0;  // clk-side reset epoch when the last request was issued
  reg [TGT_W-1:0] issued_target;
  reg issued_lost_write;
  reg [PAYLOAD_W-1:0] issued_payload;

  // clk side: requests delivered, and resets that may swallow one in flight
  reg [31:0] delivered_count = 0;
  reg [31:0] reset_epoch = 0;

  always @(posedge tck) tlr_at_rise <= tlr;

  always @(negedge tck) begin
    if (upd_accept && !tlr_at_rise) begin
      issued_count <= issued_count + 1;
      issued_epoch <= reset_epoch;
      issued_target <= upd_target;
      issued_lost_write <= upd_lost_write;
      issued_payload <= upd_payload;
    end
  end

  // A request that reaches the clk side in the adopt window (reset or TLR and 3 cycles after,
  // plus 2 synchronizer cycles and a margin) may be adopted without a strobe.
  localparam integer ADOPT_RISK_CYCLES = 7;
  integer adopt_risk = 0;

  always @(posedge clk) begin
    if (!rst_n || tap_reset) begin
      adopt_risk <= ADOPT_RISK_CYCLES;
    end else if (adopt_risk != 0) begin
      adopt_risk <= adopt_risk - 1;
    end
    if (!rst_n || tap_reset || (adopt_risk != 0)) begin
      reset_epoch <= reset_epoch + 1;
    end
    if (rst_n && any_strobe) begin
      delivered_count <= issued_count;  // a strobe consumes the one request in flight
    end
  end

  wire outstanding = (issued_count != delivered_count);

  // ---------------------------------------------------------------- clk side
  a_one_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(strobes));

  a_strobe_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) any_strobe |-> outstanding);

  a_bundle_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_strobe |-> (strobes == (5'd1 << issued_target)) &&
                     (wr_payload == issued_payload) && (wr_lost_write == issued_lost_write));

  // ---------------------------------------------------------------- TCK side
  // Busy from the toggling falling edge until the ack returns, unless a reset may have
  // adopted the request.
  a_busy_until_ack :
  assert property (@(posedge tck) disable iff (tlr)
      outstanding && (issued_epoch == reset_epoch) |-> busy);

  a_hold_stable_while_busy :
  assert property (@(negedge tck) disable iff (tlr)
      busy |=> $stable({hold_target, hold_lost_write, hold_payload}));

  // ---------------------------------------------------------------- status path
  reg s_req_prev = 1'b0;
  reg rst_n_prev = 1'b0;
  reg [STATUS_WORD_W-1:0] status_prev;
  reg [31:0] s_toggles = 0;  // s_req toggles seen on the clk side
  reg [STATUS_WORD_W-1:0] published;  // snapshot of the last publish

  always @(posedge clk) begin
    s_req_prev <= s_req;
    rst_n_prev <= rst_n;
    status_prev <= status_word;
    if (s_req != s_req_prev) begin
      s_toggles <= s_toggles + 1;
      if (rst_n_prev) begin
        published <= status_prev;  // the snapshot loads with the toggle; in reset it holds
      end
    end
  end

  reg [31:0] s_toggles_q = 0;  // values at the previous rising TCK edge
  reg [STATUS_WORD_W-1:0] published_q;
  reg [STATUS_WORD_W-1:0] copy_q;
  reg tlr_q = 1'b1;
  reg [31:0] s_copied = 0;  // toggle count at the last copy
  wire copy_changed = (tck_status_word != copy_q) && !tlr_q;

  always @(posedge tck) begin
    s_toggles_q <= s_toggles;
    published_q <= published;
    copy_q <= tck_status_word;
    tlr_q <= tlr;
    if (copy_changed) begin
      s_copied <= s_toggles_q;
    end
  end

  a_status_copy_new_toggle :
  assert property (@(posedge tck) disable iff (tlr)
      copy_changed |-> (s_toggles_q != s_copied) && (tck_status_word == published_q));

  // ---------------------------------------------------------------- cover points
  c_request_delivered :
  cover property (@(posedge clk) disable iff (!rst_n) wr_control);

  c_tap_reset_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) tap_reset && outstanding);

endmodule
