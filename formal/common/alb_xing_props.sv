// Proof harness of the crossing alb_xing. Config path: every write strobe delivers, whole, the
// bundle of the last request loaded into the holding register, once. Status path
// (ALB_XING_STATUS): every TCK-side copy takes a snapshot held for at least one clk period that is
// the word last published. Data words (the status word with its run flag) are tracked at one free,
// fixed bit position (bit_pos), so the proof covers every bit. The crossing takes a block's widths:
// the LBIST's (default) or, with ALB_MBIST, the MBIST's from its definitions and the configuration
// parameters below.

module alb_xing_props #(
`ifdef ALB_MBIST
    parameter integer NUM_MEMS = 1,
    parameter integer ADDR_W = 8,
    parameter integer DATA_W = 8,
    parameter integer ROW_W = 6,
    parameter integer SPARE_ROWS_MAX = 1,
    parameter integer SPARE_IOS_MAX = 1,
    parameter integer USER_ELEMENTS = 8,
    parameter integer FAIL_LOG_DEPTH = 4
`else
    parameter integer NUM_CHAINS = 4,
    parameter integer MAX_CHAIN_LEN = 64,
    parameter integer PRPG_W = 32,
    parameter integer MISR_W = 32,
    parameter integer NUM_DOMAINS = 1,
    parameter integer MASK_ENTRIES = 4,
    parameter integer CKPT_DEPTH = 8,
    parameter integer PATTERN_W = 16
`endif
) (
    gclk,
    tck_go,
    trst_n,
    rst_n_in,
    tlr_next_in,
    accept_in,
    target_in,
    payload_in,
    lost_write_in,
    status_in,
    status_run_in
);

`ifdef ALB_MBIST
  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"
`else
  `include "alb_lbist_defs.vh"
  localparam integer PROGRESS_W = PATTERN_W;
`endif
  localparam integer WORD_W = STATUS_WORD_W + 1;  // the status word and its run flag

  (* gclk *) input wire gclk;
  input wire tck_go;  // TCK edge wanted on this step
  input wire trst_n;
  input wire rst_n_in;
  input wire tlr_next_in;  // state_next == TLR: whatever TMS gives
  input wire accept_in;
  input wire [TGT_W-1:0] target_in;
  input wire [PAYLOAD_W-1:0] payload_in;
  input wire lost_write_in;
  input wire [STATUS_WORD_W-1:0] status_in;
  input wire status_run_in;

  // ---------------------------------------------------------------- clocks
  // clk toggles on every step. A TCK level lasts at least one clk period (two steps), which is
  // f_tck <= f_clk / 2 at any duty cycle the specification allows; TCK may stop for any time.
  reg clk_reg;
  reg tck_reg;
  reg [1:0] tck_age = 2'd0;  // steps since the last TCK edge, saturating at 2

  wire tck_edge = tck_go && (tck_age == 2'd2);
  wire tck_rise = tck_edge && !tck_reg;  // edges seen at the next step
  wire tck_fall = tck_edge && tck_reg;
  wire clk_rise = !clk_reg;

  always @(posedge gclk) begin
    clk_reg <= ~clk_reg;
    if (tck_edge) begin
      tck_reg <= ~tck_reg;
      tck_age <= 2'd1;
    end else if (tck_age != 2'd2) begin
      tck_age <= tck_age + 2'd1;
    end
  end

  wire clk = clk_reg;
  wire tck = tck_reg;

  // Power-up: TRST* (or the chip's power-on reset) and clk reset are asserted at the first step.
  reg  power_up = 1'b1;
  always @(posedge gclk) power_up <= 1'b0;
  always @* begin
    if (power_up) begin
      assume (!trst_n);
    end
  end

  // The TAP sends only the block's targets.
  always @* assume (target_in < NUM_TGT);

  // ---------------------------------------------------------------- TAP side, as alb_tap drives it
  // Rising-edge flops. TRST* sets the TLR flag at once and holds the state machine in
  // Test-Logic-Reset until two rising edges after its release; there, tlr_next is whatever TMS
  // gives (free). Otherwise the flag loads tlr_next. accept is not reset by TRST* and is raised
  // only when busy is low and Update-DR is entered (tlr_next low): at least four rising edges
  // after the last Update-DR or Test-Logic-Reset (the harness allows three). A TRST* just before
  // the rising edge into Update-DR may still let accept rise, as in silicon (the harness allows
  // it at the first edge after any TRST*). The payload is the free input itself: the crossing
  // samples it only at the loading falling edge, where a rising-edge flop would hold any value.
  wire busy;
  reg tlr_reg;
  reg upd_accept_reg;
  reg [TGT_W-1:0] upd_target_reg;
  reg upd_lost_write_reg;
  reg [1:0] update_gap;  // rising edges since the last accept or TLR, saturating at 3

  wire accept_next = accept_in && !busy && !tlr_next_in && (update_gap == 2'd3);

  reg [1:0] trst_release;  // rising edges left with the state machine held in reset

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tlr_reg <= 1'b1;
      trst_release <= 2'd2;
    end else begin
      tlr_reg <= tlr_next_in || (trst_release != 2'd0);
      trst_release <= (trst_release != 2'd0) ? trst_release - 2'd1 : 2'd0;
    end
  end

  always @(posedge tck) begin
    if (tlr_reg || tlr_next_in || accept_next) begin
      update_gap <= 2'd0;
    end else if (update_gap != 2'd3) begin
      update_gap <= update_gap + 2'd1;
    end
  end

  always @(posedge tck) begin
    upd_accept_reg <= accept_next;
    upd_target_reg <= target_in;
    upd_lost_write_reg <= lost_write_in;
  end

  // clk reset, synchronous to clk, asserted at power-up
  reg rst_n_reg = 1'b0;
  always @(posedge clk) rst_n_reg <= rst_n_in;

  wire [NUM_TGT-1:0] wr_strobe;
  wire [PAYLOAD_W-1:0] wr_payload;
  wire wr_lost_write;
  wire [STATUS_WORD_W-1:0] tck_status_word;

  alb_xing #(
      .TGT_W(TGT_W),
      .NUM_TGT(NUM_TGT),
      .PAYLOAD_W(PAYLOAD_W),
      .STATUS_W(STATUS_WORD_W),
      .PROGRESS_W(PROGRESS_W)
  ) dut (
      .tck(tck),
      .tlr(tlr_reg),
      .tlr_next(tlr_next_in),
      .upd_accept(upd_accept_reg),
      .upd_target(upd_target_reg),
      .upd_payload(payload_in),
      .upd_lost_write(upd_lost_write_reg),
      .busy(busy),
      .tck_status_word(tck_status_word),
      .tck_progress(),
      .clk(clk),
      .rst_n(rst_n_reg),
      .wr_strobe(wr_strobe),
      .wr_payload(wr_payload),
      .wr_lost_write(wr_lost_write),
      .tap_reset(),
      .status_word(status_in),  // any value; sampled on clk edges only
      .status_run(status_run_in),
      .progress({PROGRESS_W{1'b0}})
  );

  // Handshake and control facts are asserted by the control tasks and assumed by the data tasks
  // (ALB_XING_DATA), which prove the data at bit_pos by k-induction on top of them.
`ifdef ALB_XING_DATA
  `define ALB_XING_FACT assume
`else
  `define ALB_XING_FACT assert
`endif

`ifndef ALB_XING_STATUS
  // ---------------------------------------------------------------- config path
  // A request is loaded on the falling edge when accept is high and the TLR flag was low at the
  // rising edge before (specification, "The crossing"); a strobe consumes it. Target and
  // LOST_WRITE are tracked whole, the payload at bit_pos.
  reg [$clog2(PAYLOAD_W)-1:0] bit_pos;  // free initial value, then held
  always @(posedge gclk) bit_pos <= bit_pos;
  always @* assume (bit_pos < PAYLOAD_W);

  wire [NUM_TGT-1:0] strobes = wr_strobe;
  wire [NUM_TGT-1:0] strobe_one = {{(NUM_TGT - 1) {1'b0}}, 1'b1};
  wire any_strobe = |strobes;

  reg tlr_at_rise = 1'b1;  // as the TLR flag at power-up
  reg tck_risen = 1'b0;  // the design's TLR sample is defined from the first rising edge on
  reg pending = 1'b0;  // a loaded request not yet delivered
  reg issued_any = 1'b0;
  reg [TGT_W-1:0] issued_target;
  reg issued_lost_write;
  reg issued_payload_bit;

  wire issue = tck_fall && upd_accept_reg && !tlr_at_rise;

  always @(posedge gclk) begin
    if (tck_rise) begin
      tlr_at_rise <= tlr_reg;
      tck_risen   <= 1'b1;
    end
    if (issue) begin
      issued_any <= 1'b1;
      issued_target <= upd_target_reg;
      issued_lost_write <= upd_lost_write_reg;
      issued_payload_bit <= payload_in[bit_pos];
    end
    if (issue) begin
      pending <= 1'b1;
    end else if (clk_rise && rst_n_reg && any_strobe) begin
      pending <= 1'b0;
    end
  end

  always @* begin
    if (rst_n_reg) begin
      `ALB_XING_FACT((strobes & (strobes - strobe_one)) == {NUM_TGT{1'b0}});
      if (any_strobe) begin
        `ALB_XING_FACT(pending);
        `ALB_XING_FACT(strobes == (strobe_one << issued_target));
        `ALB_XING_FACT(wr_lost_write == issued_lost_write);
      end
    end
    // The holding register loads exactly when the harness issues, and never from a capture to
    // the end of its strobe.
    `ALB_XING_FACT(tck_risen ? (dut.tlr_seen_reg == tlr_at_rise) : tlr_at_rise);
    `ALB_XING_FACT(!pending || issued_any);
    `ALB_XING_FACT(!issued_any || tck_risen);
    if (issue) begin
      `ALB_XING_FACT(!(clk_rise && dut.capture) && !(rst_n_reg && any_strobe));
    end
  end

`ifdef ALB_XING_DATA
  always @* begin
    if (issued_any) begin
      assert (dut.hold_payload_reg[bit_pos] == issued_payload_bit);
    end
    if (rst_n_reg && any_strobe) begin
      assert (wr_payload[bit_pos] == dut.hold_payload_reg[bit_pos]);
      assert (wr_payload[bit_pos] == issued_payload_bit);
    end
  end
`endif

`else
  // ---------------------------------------------------------------- status path
  // Publish: the clk side loads the snapshot and toggles s_req. Copy: the TCK side loads
  // status_copy_reg on a rising edge. Both events are the design's; what they move is checked
  // at bit_pos against the harness's own record of the live word at each publish.
  reg [$clog2(WORD_W)-1:0] bit_pos;  // free initial value, then held
  always @(posedge gclk) bit_pos <= bit_pos;
  always @* assume (bit_pos < WORD_W);

  wire [WORD_W-1:0] live_word = {status_run_in, status_in};
  wire [WORD_W-1:0] snapshot_word = {dut.snapshot_run_reg, dut.snapshot_reg};
  wire [WORD_W-1:0] copy_word = {dut.copy_run_reg, tck_status_word};
  wire publish_now = clk_rise && dut.publish;
  wire copy_now = tck_rise && !tlr_reg && (dut.tlr_hold_reg == 3'd0) &&
      (dut.s_req_tck_sync != dut.s_ack_reg);
  wire snapshot_bit = snapshot_word[bit_pos];

  reg published_valid = 1'b0;  // some word was published since power-up
  reg publish_prev = 1'b0;  // a publish one step ago: the snapshot changed at this step
  reg published_bit;  // live word at the last publish
  reg snapshot_prev_bit;  // snapshot one step ago
  reg copy_known = 1'b0;  // a TLR edge has reset the copy since power-up
  reg copy_expected_bit;  // 0 after TLR, else the word of the last copy

  always @(posedge gclk) begin
    publish_prev <= publish_now;
    snapshot_prev_bit <= snapshot_bit;
    if (publish_now) begin
      published_valid <= 1'b1;
      published_bit   <= live_word[bit_pos];
    end
    if (tck_rise && tlr_reg) begin
      copy_known <= 1'b1;
      copy_expected_bit <= 1'b0;
    end else if (copy_now) begin
      copy_expected_bit <= published_bit;
    end
  end

  // A copy edge comes after some publish, and a clk period or more after the last one.
  always @* begin
    if (copy_now) begin
      `ALB_XING_FACT(published_valid);
      `ALB_XING_FACT(!publish_prev);
    end
  end

`ifdef ALB_XING_DATA
  // Snapshot changes land on clk edges two steps apart: equal to the previous step's value means
  // unchanged for at least one clk period before this edge.
  always @* begin
    if (published_valid) begin
      assert (snapshot_bit == published_bit);
    end
    if (copy_now) begin
      assert (snapshot_bit == snapshot_prev_bit);
      assert (snapshot_bit == published_bit);
    end
    if (copy_known) begin
      assert (copy_word[bit_pos] == copy_expected_bit);
    end
  end
`endif

  // Not vacuous: a copy after a clk reset that came while a transfer was in flight.
  reg reset_mid_transfer = 1'b0;
  always @(posedge gclk) begin
    if (tck_rise && tlr_reg) begin
      reset_mid_transfer <= 1'b0;
    end else if (clk_rise && !rst_n_reg && published_valid && (dut.s_req_reg != dut.s_ack_reg)) begin
      reset_mid_transfer <= 1'b1;
    end
  end

  always @* begin
    cover (copy_now && reset_mid_transfer);
  end
`endif

endmodule

`ifdef ALB_SYNC_LATE
// alb_sync whose first flop may resolve to the old value, once per change: a change arrives
// after STAGES or STAGES + 1 cycles, as in the crossing bench's random-latency model.
module alb_sync #(
    parameter integer WIDTH  = 1,
    parameter integer STAGES = 2
) (
    input wire clk,
    input wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  wire [WIDTH-1:0] resolve_old;  // left undriven: the proof flow makes it a free input
  reg [WIDTH-1:0] late_reg;  // the first flop resolved late at the last edge
  reg [WIDTH*STAGES-1:0] stages_reg;

  wire [WIDTH-1:0] first = stages_reg[WIDTH-1:0];
  wire [WIDTH-1:0] late = resolve_old & ~late_reg & (d ^ first);

  always @(posedge clk) begin
    late_reg   <= late;
    stages_reg <= {stages_reg[WIDTH*(STAGES-1)-1:0], (d & ~late) | (first & late)};
  end

  assign q = stages_reg[WIDTH*STAGES-1-:WIDTH];

endmodule
`endif
