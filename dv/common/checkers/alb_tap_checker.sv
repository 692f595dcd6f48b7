// Bound checker of the TAP core alb_tap (every block) against a reference 1149.1 state machine:
// reset by TMS, the TLR flag and its synchronous part tlr_next, TDO enable only while shifting,
// the one-cycle update accept. The bind at the end puts it in every alb_tap.

module alb_tap_checker (
    tck,
    tms,
    trst_n,
    trst_sync_n,
    tdo_en,
    tlr,
    tlr_next,
    upd_accept,
    busy
);

  input wire tck;
  input wire tms;
  input wire trst_n;
  input wire trst_sync_n;
  input wire tdo_en;
  input wire tlr;
  input wire tlr_next;
  input wire upd_accept;
  input wire busy;

  // ---------------------------------------------------------------- reference state machine
  localparam [3:0] S_TLR = 4'd0;
  localparam [3:0] S_RTI = 4'd1;
  localparam [3:0] S_SELECT_DR = 4'd2;
  localparam [3:0] S_CAPTURE_DR = 4'd3;
  localparam [3:0] S_SHIFT_DR = 4'd4;
  localparam [3:0] S_EXIT1_DR = 4'd5;
  localparam [3:0] S_PAUSE_DR = 4'd6;
  localparam [3:0] S_EXIT2_DR = 4'd7;
  localparam [3:0] S_UPDATE_DR = 4'd8;
  localparam [3:0] S_SELECT_IR = 4'd9;
  localparam [3:0] S_CAPTURE_IR = 4'd10;
  localparam [3:0] S_SHIFT_IR = 4'd11;
  localparam [3:0] S_EXIT1_IR = 4'd12;
  localparam [3:0] S_PAUSE_IR = 4'd13;
  localparam [3:0] S_EXIT2_IR = 4'd14;
  localparam [3:0] S_UPDATE_IR = 4'd15;

  function automatic [3:0] tap_next(input [3:0] s, input t);
    case (s)
      S_TLR:        tap_next = t ? S_TLR : S_RTI;
      S_RTI:        tap_next = t ? S_SELECT_DR : S_RTI;
      S_SELECT_DR:  tap_next = t ? S_SELECT_IR : S_CAPTURE_DR;
      S_CAPTURE_DR: tap_next = t ? S_EXIT1_DR : S_SHIFT_DR;
      S_SHIFT_DR:   tap_next = t ? S_EXIT1_DR : S_SHIFT_DR;
      S_EXIT1_DR:   tap_next = t ? S_UPDATE_DR : S_PAUSE_DR;
      S_PAUSE_DR:   tap_next = t ? S_EXIT2_DR : S_PAUSE_DR;
      S_EXIT2_DR:   tap_next = t ? S_UPDATE_DR : S_SHIFT_DR;
      S_UPDATE_DR:  tap_next = t ? S_SELECT_DR : S_RTI;
      S_SELECT_IR:  tap_next = t ? S_TLR : S_CAPTURE_IR;
      S_CAPTURE_IR: tap_next = t ? S_EXIT1_IR : S_SHIFT_IR;
      S_SHIFT_IR:   tap_next = t ? S_EXIT1_IR : S_SHIFT_IR;
      S_EXIT1_IR:   tap_next = t ? S_UPDATE_IR : S_PAUSE_IR;
      S_PAUSE_IR:   tap_next = t ? S_EXIT2_IR : S_PAUSE_IR;
      S_EXIT2_IR:   tap_next = t ? S_UPDATE_IR : S_SHIFT_IR;
      default:      tap_next = t ? S_SELECT_DR : S_RTI;  // S_UPDATE_IR
    endcase
  endfunction

  reg [3:0] ref_state;
  reg [1:0] release_edges;  // TRST* release passes a two-flop synchronizer: TLR for two more edges
  reg [2:0] tms_high_edges = 3'd0;  // consecutive rising edges with TMS high, saturating at 5

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ref_state <= S_TLR;
      release_edges <= 2'd0;
    end else if (release_edges != 2'd2) begin
      ref_state <= S_TLR;
      release_edges <= release_edges + 2'd1;
    end else begin
      ref_state <= tap_next(ref_state, tms);
    end
  end

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tms_high_edges <= 3'd0;
    end else if (!tms) begin
      tms_high_edges <= 3'd0;
    end else if (tms_high_edges != 3'd5) begin
      tms_high_edges <= tms_high_edges + 3'd1;
    end
  end

  // Checks pause while the TAP is held in reset and at the first rising edge after any TRST*
  // pulse: a simulator whose reset synchronizer starts at 0 never sees a falling edge on the
  // TAP's reset, and an accept latched just before a TRST* pulse legally outlives it (it is not
  // reset by TRST*, so the crossing's load never depends on it).
  reg trst_since_edge;
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) trst_since_edge <= 1'b1;
    else trst_since_edge <= 1'b0;
  end
  // The reference state is known after a TRST* or after five TMS-high edges from any state.
  reg ref_known = 1'b0;
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) ref_known <= 1'b1;
    else if (tms_high_edges == 3'd5) ref_known <= 1'b1;
  end
  wire checks_off = !trst_n || !trst_sync_n || trst_since_edge || !ref_known;

  // upd_accept is not reset by TRST*: it is defined from the first rising edge on.
  reg  accept_defined = 1'b0;
  always @(posedge tck) accept_defined <= 1'b1;

  reg tlr_next_q;
  reg trst_sync_n_q;  // reset not held at the last rising edge
  always @(posedge tck) begin
    tlr_next_q <= tlr_next;
    trst_sync_n_q <= trst_sync_n;
  end

  // ---------------------------------------------------------------- properties
  a_tms_reset :
  assert property (@(posedge tck) disable iff (checks_off) (tms_high_edges == 3'd5) |-> tlr);

  a_tlr_flag :
  assert property (@(posedge tck) disable iff (checks_off) tlr == (ref_state == S_TLR));

  // The reference state is also the held TLR while TRST* holds the state machine: tlr_next then
  // follows TMS, as the table from Test-Logic-Reset gives.
  a_tlr_next_table :
  assert property (@(posedge tck) disable iff (!ref_known || !trst_n) tlr_next == (tap_next(
      ref_state, tms
  ) == S_TLR));

  a_tlr_loads_next :
  assert property (@(posedge tck) disable iff (checks_off || !trst_sync_n_q) tlr == tlr_next_q);

  // tdo_en moves on the falling edge: the value seen at a rising edge is that of the state
  // the cycle spent.
  a_tdo_en_shift_only :
  assert property (@(posedge tck) disable iff (checks_off)
      tdo_en == ((ref_state == S_SHIFT_DR) || (ref_state == S_SHIFT_IR)));

  a_accept_one_cycle :
  assert property (@(posedge tck) disable iff (checks_off)
      accept_defined && upd_accept |=> !upd_accept);

  a_accept_into_update_dr :
  assert property (@(posedge tck) disable iff (checks_off)
      accept_defined && upd_accept |-> (ref_state == S_UPDATE_DR) && !$past(
      busy
  ));

  c_accept :
  cover property (@(posedge tck) disable iff (checks_off) upd_accept);

  c_update_dr_while_busy :
  cover property (@(posedge tck) disable iff (checks_off) (ref_state == S_UPDATE_DR) && $past(
      busy
  ) && !upd_accept);

endmodule

`default_nettype none  // a renamed unit signal is an error, not a new net

bind alb_tap alb_tap_checker u_tap_checker (
    .tck(tck),
    .tms(tms),
    .trst_n(trst_n),
    .trst_sync_n(trst_sync_n),
    .tdo_en(tdo_en),
    .tlr(tlr),
    .tlr_next(tlr_next),
    .upd_accept(upd_accept),
    .busy(busy)
);

`default_nettype wire
