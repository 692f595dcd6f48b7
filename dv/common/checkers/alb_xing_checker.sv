// Bound checker of the crossing alb_xing (every block): one strobe per request and whole bundles
// on the config path, req cleared only after two synchronous TLR samples, busy over the whole
// handshake, a held holding register, and status copies (word and run flag) only of settled,
// newly published snapshots. The bind at the end puts it in every alb_xing.

module alb_xing_checker #(
    parameter integer TGT_W = 3,
    parameter integer NUM_TGT = 6,
    parameter integer PAYLOAD_W = 165,
    parameter integer STATUS_W = 130
) (
    tck,
    tlr,
    upd_accept,
    upd_target,
    upd_payload,
    upd_lost_write,
    busy,
    tck_status_word,
    copy_run,
    clk,
    rst_n,
    wr_strobe,
    wr_payload,
    wr_lost_write,
    tap_reset,
    status_word,
    status_run,
    tlr_next,
    hold_target,
    hold_lost_write,
    hold_payload,
    req,
    s_req,
    publish,
    snapshot,
    snapshot_run,
    s_req_tck_sync,
    s_ack,
    tlr_hold_done
);

  localparam integer WORD_W = STATUS_W + 1;  // the status word and its run flag, as they cross

  input wire tck;
  input wire tlr;
  input wire upd_accept;
  input wire [TGT_W-1:0] upd_target;
  input wire [PAYLOAD_W-1:0] upd_payload;
  input wire upd_lost_write;
  input wire busy;
  input wire [STATUS_W-1:0] tck_status_word;
  input wire copy_run;  // run flag of the status copy
  input wire clk;
  input wire rst_n;
  input wire [NUM_TGT-1:0] wr_strobe;
  input wire [PAYLOAD_W-1:0] wr_payload;
  input wire wr_lost_write;
  input wire tap_reset;
  input wire [STATUS_W-1:0] status_word;
  input wire status_run;
  input wire tlr_next;
  // internal: holding register, handshake flops, publish and the TLR hold-off of copies
  input wire [TGT_W-1:0] hold_target;
  input wire hold_lost_write;
  input wire [PAYLOAD_W-1:0] hold_payload;
  input wire req;
  input wire s_req;
  input wire publish;
  input wire [STATUS_W-1:0] snapshot;
  input wire snapshot_run;
  input wire s_req_tck_sync;
  input wire s_ack;
  input wire tlr_hold_done;  // the TLR_HOLD_EDGES count after Test-Logic-Reset has run out

  wire copy = !tlr && tlr_hold_done && (s_req_tck_sync != s_ack);

  wire [NUM_TGT-1:0] strobes = wr_strobe;
  wire any_strobe = |strobes;
  wire [WORD_W-1:0] status_in = {status_run, status_word};
  wire [WORD_W-1:0] copy_word = {copy_run, tck_status_word};
  wire [WORD_W-1:0] snapshot_word = {snapshot_run, snapshot};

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
      any_strobe |-> (strobes == ({{(NUM_TGT - 1) {1'b0}}, 1'b1} << issued_target)) &&
                     (wr_payload == issued_payload) && (wr_lost_write == issued_lost_write));

  // ---------------------------------------------------------------- TCK side
  // Busy from the toggling falling edge until the ack returns, unless a reset may have
  // adopted the request.
  a_busy_until_ack :
  assert property (@(posedge tck) disable iff (tlr)
      outstanding && (issued_epoch == reset_epoch) |-> busy);

  a_hold_stable_while_busy :
  assert property (@(negedge tck) disable iff (tlr) busy |=> $stable(
      {hold_target, hold_lost_write, hold_payload}
  ));

  // req: toggled by an issued request, cleared only on a falling edge after tlr_next was high at
  // the two rising edges before (specification, "The crossing").
  reg tlr_next_q1 = 1'b0;  // tlr_next at the last rising edge
  reg tlr_next_q2 = 1'b0;  // and at the one before
  // req and the two samples are not reset: checks start at the second falling edge after two
  // rising edges, when the samples the design used at the falling edge before are real.
  reg [1:0] tck_rises = 2'd0;
  reg [1:0] tck_falls = 2'd0;
  wire req_clear = tlr_next_q1 && tlr_next_q2;
  wire req_toggle = upd_accept && !tlr_at_rise;

  always @(posedge tck) begin
    tlr_next_q1 <= tlr_next;
    tlr_next_q2 <= tlr_next_q1;
  end

  always @(posedge tck) if (tck_rises != 2'd2) tck_rises <= tck_rises + 2'd1;
  always @(negedge tck) if (tck_rises == 2'd2 && tck_falls != 2'd3) tck_falls <= tck_falls + 2'd1;

  a_req_cleared_after_two_tlr :
  assert property (@(negedge tck) disable iff (tck_falls < 2'd2) req_clear |=> !req);

  a_req_falls_only_by_toggle_or_tlr :
  assert property (@(negedge tck) disable iff (tck_falls < 2'd2) $fell(
      req
  ) |-> $past(
      req_clear || req_toggle
  ));

  a_req_rises_only_by_toggle :
  assert property (@(negedge tck) disable iff (tck_falls < 2'd2) $rose(
      req
  ) |-> $past(
      req_toggle && !req_clear
  ));

  // ---------------------------------------------------------------- status path
  reg s_req_prev = 1'b0;
  reg rst_n_prev = 1'b0;
  reg [WORD_W-1:0] status_prev;
  reg [31:0] s_toggles = 0;  // s_req toggles seen on the clk side
  reg [WORD_W-1:0] published;  // snapshot of the last publish

  always @(posedge clk) begin
    s_req_prev  <= s_req;
    rst_n_prev  <= rst_n;
    status_prev <= status_in;
    if (s_req != s_req_prev) begin
      s_toggles <= s_toggles + 1;
      if (rst_n_prev) begin
        published <= status_prev;  // the snapshot loads with the toggle; in reset it holds
      end
    end
  end

  reg [31:0] s_toggles_q = 0;  // values at the previous rising TCK edge
  reg [WORD_W-1:0] published_q;
  reg [WORD_W-1:0] copy_q;
  reg tlr_q = 1'b1;
  reg [31:0] s_copied = 0;  // toggle count at the last copy
  wire copy_changed = (copy_word != copy_q) && !tlr_q;

  always @(posedge tck) begin
    s_toggles_q <= s_toggles;
    published_q <= published;
    copy_q <= copy_word;
    tlr_q <= tlr;
    if (copy_changed) begin
      s_copied <= s_toggles_q;
    end
  end

  // Copy checks start at the first TLR: a simulation can start with TRST* low and no reset edge
  // applied yet, which silicon's level-sensitive reset does not.
  reg tap_was_reset = 1'b0;

  always @(posedge tck) if (tlr) tap_was_reset <= 1'b1;

  a_status_copy_new_toggle :
  assert property (@(posedge tck) disable iff (tlr || !tap_was_reset)
      copy_changed |-> (s_toggles_q != s_copied) && (copy_word == published_q));

  // Every copy takes a snapshot that has not changed for at least one clk period before the copy
  // edge and is the word of the last publish; the copy is 0 after TLR, else that word.
  realtime snapshot_changed_at = 0.0;
  realtime clk_rise_at = 0.0;
  realtime clk_period = 0.0;
  reg [WORD_W-1:0] last_published;
  reg published_valid = 1'b0;
  reg [WORD_W-1:0] copy_expected;
  reg copy_known = 1'b0;

  always @(snapshot_word) snapshot_changed_at = $realtime;

  always @(posedge clk) begin
    clk_period  = $realtime - clk_rise_at;
    clk_rise_at = $realtime;
    if (publish) begin
      last_published  <= status_in;
      published_valid <= 1'b1;
    end
  end

  always @(posedge tck) begin
    if (tlr) begin
      copy_expected <= {WORD_W{1'b0}};
      copy_known <= 1'b1;
    end else if (copy) begin
      copy_expected <= last_published;
    end
  end

  a_copy_snapshot_settled :
  assert property (@(posedge tck) disable iff (tlr || !tap_was_reset)
      copy |-> published_valid && (snapshot_word == last_published) &&
               ($realtime - snapshot_changed_at >= clk_period));

  a_copy_word :
  assert property (@(posedge tck) copy_known |-> (copy_word == copy_expected));

  // Not vacuous: a copy after a clk reset that came while a status transfer was in flight.
  reg reset_mid_transfer = 1'b0;

  always @(posedge clk) begin
    if (tap_reset) reset_mid_transfer <= 1'b0;
    else if (!rst_n && published_valid && (s_req != s_ack)) reset_mid_transfer <= 1'b1;
  end

  c_copy_after_mid_transfer_reset :
  cover property (@(posedge tck) disable iff (tlr) copy && reset_mid_transfer);

  // ---------------------------------------------------------------- cover points
  c_request_delivered :
  cover property (@(posedge clk) disable iff (!rst_n) any_strobe);

  c_tap_reset_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) tap_reset && outstanding);

endmodule

`default_nettype none  // a renamed unit signal is an error, not a new net

bind alb_xing alb_xing_checker #(
    .TGT_W(TGT_W),
    .NUM_TGT(NUM_TGT),
    .PAYLOAD_W(PAYLOAD_W),
    .STATUS_W(STATUS_W)
) u_xing_checker (
    .tck(tck),
    .tlr(tlr),
    .upd_accept(upd_accept),
    .upd_target(upd_target),
    .upd_payload(upd_payload),
    .upd_lost_write(upd_lost_write),
    .busy(busy),
    .tck_status_word(tck_status_word),
    .copy_run(copy_run_reg),
    .clk(clk),
    .rst_n(rst_n),
    .wr_strobe(wr_strobe),
    .wr_payload(wr_payload),
    .wr_lost_write(wr_lost_write),
    .tap_reset(tap_reset),
    .status_word(status_word),
    .status_run(status_run),
    .tlr_next(tlr_next),
    .hold_target(hold_target_reg),
    .hold_lost_write(hold_lost_write_reg),
    .hold_payload(hold_payload_reg),
    .req(req_reg),
    .s_req(s_req_reg),
    .publish(publish),
    .snapshot(snapshot_reg),
    .snapshot_run(snapshot_run_reg),
    .s_req_tck_sync(s_req_tck_sync),
    .s_ack(s_ack_reg),
    .tlr_hold_done(tlr_hold_reg == '0)
);

`default_nettype wire
