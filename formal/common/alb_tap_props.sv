// Proof harness of the TAP core alb_tap under any register map: the state machine against the
// 1149.1 next-state table at every rising TCK edge, TRST* reset and release, and Test-Logic-Reset
// after five TCKs of TMS high. The core takes a block's widths: the LBIST's (default) or, with
// ALB_MBIST, the MBIST's from its definitions and the configuration parameters below.

module alb_tap_props #(
`ifdef ALB_MBIST
    parameter integer NUM_MEMS = 1,
    parameter integer ADDR_W = 8,
    parameter integer DATA_W = 8,
    parameter integer ROW_W = 6,
    parameter integer SPARE_ROWS_MAX = 1,
    parameter integer SPARE_IOS_MAX = 1,
    parameter integer USER_ELEMENTS = 8,
    parameter integer FAIL_LOG_DEPTH = 4,
    parameter [31:0] IDCODE = 32'h1A1B_1001
`else
    parameter integer NUM_CHAINS = 4,
    parameter integer MAX_CHAIN_LEN = 64,
    parameter integer PRPG_W = 32,
    parameter integer MISR_W = 32,
    parameter integer NUM_DOMAINS = 1,
    parameter integer MASK_ENTRIES = 4,
    parameter integer CKPT_DEPTH = 8,
    parameter integer PATTERN_W = 16,
    parameter [31:0] IDCODE = 32'h1A1B_0001
`endif
) (
    gclk,
    tms,
    tdi,
    trst_n,
    busy,
    map_hit,
    map_len,
    map_writable,
    map_lost_on_drop,
    map_clears_lost,
    map_target,
    map_capture
);

  function integer max2;
    input integer a;
    input integer b;
    begin
      max2 = (a > b) ? a : b;
    end
  endfunction

`ifdef ALB_MBIST
  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  // The register lengths as alb_mbist takes them.
  localparam integer CONFIG_DR_LEN = max2(CFG_LEN, RESULT_W);
  localparam integer ALGO_DR_LEN = max2(ALG_LEN, RESULT_W);
  localparam integer CONTROL_DR_LEN = max2(CTL_LEN, RESULT_W);
  localparam integer DIAG_DR_LEN = max2(DIAG_LEN, DIAG_UPD_LEN);
  localparam integer REPAIR_DR_LEN = max2(REP_LEN, REP_UPD_LEN);
  localparam integer WRITE_LEN_MAX = max2(
      max2(CONFIG_DR_LEN, ALGO_DR_LEN), max2(CONTROL_DR_LEN, REPAIR_DR_LEN)
  );
  localparam integer READ_LEN_MAX = max2(max2(STAT_LEN, DIAG_DR_LEN), IDCODE_LEN);
`else
  `include "alb_lbist_defs.vh"

  // The register lengths as alb_lbist takes them.
  localparam integer WRITE_LEN_MAX = max2(
      max2(CFG_LEN, MASK_LEN), max2(max2(EXP_LEN, CTL_LEN), CLEN_LEN)
  );
  localparam integer READ_LEN_MAX = max2(max2(STAT_LEN, DIAG_LEN), IDCODE_LEN);
`endif
  localparam integer DR_W = max2(WRITE_LEN_MAX, READ_LEN_MAX);
  localparam integer LEN_W = $clog2(DR_W + 1);

  (* gclk *) input wire gclk;
  input wire tms;
  input wire tdi;
  input wire trst_n;
  input wire busy;
  // Any register map: every map_ input is free at every step.
  input wire map_hit;
  input wire [LEN_W-1:0] map_len;
  input wire map_writable;
  input wire map_lost_on_drop;
  input wire map_clears_lost;
  input wire [TGT_W-1:0] map_target;
  input wire [DR_W-1:0] map_capture;

  // 1149.1 state assignments
  localparam [3:0] TLR = 4'hF;
  localparam [3:0] RTI = 4'hC;
  localparam [3:0] SELECT_DR = 4'h7;
  localparam [3:0] CAPTURE_DR = 4'h6;
  localparam [3:0] SHIFT_DR = 4'h2;
  localparam [3:0] EXIT1_DR = 4'h1;
  localparam [3:0] PAUSE_DR = 4'h3;
  localparam [3:0] EXIT2_DR = 4'h0;
  localparam [3:0] UPDATE_DR = 4'h5;
  localparam [3:0] SELECT_IR = 4'h4;
  localparam [3:0] CAPTURE_IR = 4'hE;
  localparam [3:0] SHIFT_IR = 4'hA;
  localparam [3:0] EXIT1_IR = 4'h9;
  localparam [3:0] PAUSE_IR = 4'hB;
  localparam [3:0] EXIT2_IR = 4'h8;
  localparam [3:0] UPDATE_IR = 4'hD;

  function [3:0] table_next(input [3:0] s, input t);
    case (s)
      TLR:        table_next = t ? TLR : RTI;
      RTI:        table_next = t ? SELECT_DR : RTI;
      SELECT_DR:  table_next = t ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR: table_next = t ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:   table_next = t ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:   table_next = t ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:   table_next = t ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:   table_next = t ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:  table_next = t ? SELECT_DR : RTI;
      SELECT_IR:  table_next = t ? TLR : CAPTURE_IR;
      CAPTURE_IR: table_next = t ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:   table_next = t ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:   table_next = t ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:   table_next = t ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:   table_next = t ? UPDATE_IR : SHIFT_IR;
      default:    table_next = t ? SELECT_DR : RTI;  // UPDATE_IR
    endcase
  endfunction

  // TCK toggles on every global step; TMS, TDI and TRST* change at any step.
  reg tck_reg;
  always @(posedge gclk) tck_reg <= ~tck_reg;
  wire tck = tck_reg;

  alb_tap #(
      .DR_W(DR_W),
      .TGT_W(TGT_W),
      .PAYLOAD_W(PAYLOAD_W),
      .IDCODE(IDCODE)
  ) dut (
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(),
      .tdo_en(),
      .tlr(),
      .tlr_next(),
      .ir(),
      .result(),
      .map_hit(map_hit),
      .map_len(map_len),
      .map_writable(map_writable),
      .map_lost_on_drop(map_lost_on_drop),
      .map_clears_lost(map_clears_lost),
      .map_target(map_target),
      .map_capture(map_capture),
      .upd_accept(),
      .upd_target(),
      .upd_payload(),
      .upd_lost_write(),
      .busy(busy)
  );

  wire [3:0] state = dut.state_reg;
  wire reset_active = !dut.trst_sync_n;

  // History at the rising edge: values just before it, as the flops sample them.
  reg edge_seen = 1'b0;
  reg [3:0] state_before;
  reg tms_before;
  reg reset_before;
  reg [2:0] tms_high_edges = 3'd0;  // consecutive rising edges with TMS high, saturating at 5

  always @(posedge tck) begin
    edge_seen <= 1'b1;
    state_before <= state;
    tms_before <= tms;
    reset_before <= reset_active;
    if (!tms) begin
      tms_high_edges <= 3'd0;
    end else if (tms_high_edges != 3'd5) begin
      tms_high_edges <= tms_high_edges + 3'd1;
    end
  end

  // TRST* release: the synchronized reset stays on for two rising edges with TRST* high.
  reg trst_seen = 1'b0;
  reg [1:0] release_edges;
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      trst_seen <= 1'b1;
      release_edges <= 2'd0;
    end else begin
      trst_seen <= trst_seen;  // an if without else here would drop the flop in read_slang
      if (release_edges != 2'd2) begin
        release_edges <= release_edges + 2'd1;
      end
    end
  end

  always @* begin
    if (!trst_n) begin
      assert (reset_active);
    end
    if (trst_seen) begin
      assert (reset_active == (release_edges != 2'd2));
    end
    if (reset_active) begin
      assert (state == TLR);
    end else if (edge_seen) begin
      assert (state == (reset_before ? TLR : table_next(state_before, tms_before)));
    end
    if (edge_seen || reset_active) begin
      assert (dut.tlr == (state == TLR));
    end
    if (tms_high_edges == 3'd5) begin
      assert (state == TLR);
      assert (dut.tlr);
    end
  end

endmodule
