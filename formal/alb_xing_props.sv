// Proof harness of the alb_xing config path: every write strobe delivers, whole, the bundle of
// the last request loaded into the holding register, once. tck and clk step on one global clock.

module alb_xing_props #(
    parameter integer NUM_CHAINS = 4,
    parameter integer MAX_CHAIN_LEN = 64,
    parameter integer PRPG_W = 32,
    parameter integer MISR_W = 32,
    parameter integer NUM_DOMAINS = 1,
    parameter integer MASK_ENTRIES = 4,
    parameter integer CKPT_DEPTH = 8,
    parameter integer PATTERN_W = 16
) (
    gclk,
    tck_go,
    trst_n,
    rst_n_in,
    tlr_in,
    accept_in,
    target_in,
    payload_in,
    lost_write_in
);

  `include "alb_defs.vh"

  (* gclk *) input wire gclk;
  input wire tck_go;  // TCK edge wanted on this step
  input wire trst_n;
  input wire rst_n_in;
  input wire tlr_in;
  input wire accept_in;
  input wire [TGT_W-1:0] target_in;
  input wire [PAYLOAD_W-1:0] payload_in;
  input wire lost_write_in;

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
  reg power_up = 1'b1;
  always @(posedge gclk) power_up <= 1'b0;
  always @* begin
    if (power_up) begin
      assume (!trst_n);
    end
  end

  // ---------------------------------------------------------------- TAP side, as alb_tap drives it
  // Rising-edge flops. TRST* sets the TLR flag at once. accept is not reset by TRST* and is
  // raised only when busy is low and Update-DR can be entered: at least four rising edges after
  // the last Update-DR or Test-Logic-Reset (the harness allows three). A TRST* just before the
  // rising edge into Update-DR may still let accept rise, as in silicon (the harness allows it at
  // the first edge after any TRST*).
  wire busy;
  reg tlr_reg;
  reg upd_accept_reg;
  reg [TGT_W-1:0] upd_target_reg;
  reg [PAYLOAD_W-1:0] upd_payload_reg;
  reg upd_lost_write_reg;
  reg [1:0] update_gap;  // rising edges since the last accept or TLR, saturating at 3

  wire accept_next = accept_in && !busy && !tlr_in && (update_gap == 2'd3);

  // The TAP leaves Test-Logic-Reset no sooner than two rising edges after TRST* is released.
  reg [1:0] trst_release;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tlr_reg <= 1'b1;
      trst_release <= 2'd2;
    end else begin
      tlr_reg <= tlr_in || (trst_release != 2'd0);
      trst_release <= (trst_release != 2'd0) ? trst_release - 2'd1 : 2'd0;
    end
  end

  always @(posedge tck) begin
    if (tlr_reg || tlr_in || accept_next) begin
      update_gap <= 2'd0;
    end else if (update_gap != 2'd3) begin
      update_gap <= update_gap + 2'd1;
    end
  end

  always @(posedge tck) begin
    upd_accept_reg <= accept_next;
    upd_target_reg <= target_in;
    upd_payload_reg <= payload_in;
    upd_lost_write_reg <= lost_write_in;
  end

  // clk reset, synchronous to clk, asserted at power-up
  reg rst_n_reg = 1'b0;
  always @(posedge clk) rst_n_reg <= rst_n_in;

  wire wr_config;
  wire wr_mask;
  wire wr_expect;
  wire wr_control;
  wire wr_diag;
  wire [PAYLOAD_W-1:0] wr_payload;
  wire wr_lost_write;

  alb_xing #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W),
      .NUM_DOMAINS(NUM_DOMAINS),
      .MASK_ENTRIES(MASK_ENTRIES),
      .CKPT_DEPTH(CKPT_DEPTH),
      .PATTERN_W(PATTERN_W)
  ) dut (
      .tck(tck),
      .tlr(tlr_reg),
      .upd_accept(upd_accept_reg),
      .upd_target(upd_target_reg),
      .upd_payload(upd_payload_reg),
      .upd_lost_write(upd_lost_write_reg),
      .busy(busy),
      .tck_status_word(),
      .tck_progress(),
      .clk(clk),
      .rst_n(rst_n_reg),
      .wr_config(wr_config),
      .wr_mask(wr_mask),
      .wr_expect(wr_expect),
      .wr_control(wr_control),
      .wr_diag(wr_diag),
      .wr_payload(wr_payload),
      .wr_lost_write(wr_lost_write),
      .tap_reset(),
      .status_word({STATUS_WORD_W{1'b0}}),
      .patterns_done({PATTERN_W{1'b0}})
  );

  // ---------------------------------------------------------------- requests and deliveries
  // A request is loaded on the falling edge when accept is high and the TLR flag was low at the
  // rising edge before (specification, "The crossing"); a strobe consumes it.
  wire [4:0] strobes = {wr_diag, wr_control, wr_expect, wr_mask, wr_config};
  wire any_strobe = |strobes;

  reg tlr_at_rise = 1'b1;  // as the TLR flag at power-up
  reg pending = 1'b0;  // a loaded request not yet delivered
  reg [TGT_W-1:0] issued_target;
  reg issued_lost_write;
  reg [PAYLOAD_W-1:0] issued_payload;

  wire issue = tck_fall && upd_accept_reg && !tlr_at_rise;

  always @(posedge gclk) begin
    if (tck_rise) begin
      tlr_at_rise <= tlr_reg;
    end
    if (issue) begin
      issued_target <= upd_target_reg;
      issued_lost_write <= upd_lost_write_reg;
      issued_payload <= upd_payload_reg;
    end
    if (issue) begin
      pending <= 1'b1;
    end else if (clk_rise && rst_n_reg && any_strobe) begin
      pending <= 1'b0;
    end
  end

  always @* begin
    if (rst_n_reg) begin
      assert ((strobes & (strobes - 5'd1)) == 5'd0);
      if (any_strobe) begin
        assert (pending);
        assert (strobes == (5'd1 << issued_target));
        assert (wr_payload == issued_payload);
        assert (wr_lost_write == issued_lost_write);
      end
    end
  end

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
    late_reg <= late;
    stages_reg <= {stages_reg[WIDTH*(STAGES-1)-1:0], (d & ~late) | (first & late)};
  end

  assign q = stages_reg[WIDTH*STAGES-1-:WIDTH];

endmodule
`endif
