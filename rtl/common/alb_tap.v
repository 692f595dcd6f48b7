// IEEE 1149.1 TAP core, shared by the blocks: state machine, IR, IDCODE and BYPASS, one DR shift
// register with the length check, result field, LOST_WRITE and the TCK-side half of the config
// path. The block's register map (map_*) decodes its private instructions. TDO on the falling edge.

module alb_tap #(
    parameter integer DR_W = 165,  // the block's longest register
    parameter integer TGT_W = 3,
    parameter integer PAYLOAD_W = 165,
    parameter [31:0] IDCODE = 32'h1A1B_0001
) (
    tck,
    tms,
    tdi,
    trst_n,
    tdo,
    tdo_en,
    tlr,
    tlr_next,
    ir,
    result,
    map_hit,
    map_len,
    map_writable,
    map_lost_on_drop,
    map_clears_lost,
    map_target,
    map_capture,
    upd_accept,
    upd_target,
    upd_payload,
    upd_lost_write,
    busy
);

  `include "alb_tap_defs.vh"

  localparam integer LEN_W = $clog2(DR_W + 1);

  input wire tck;
  input wire tms;
  input wire tdi;
  input wire trst_n;
  output wire tdo;
  output wire tdo_en;
  output wire tlr;
  output wire tlr_next;
  output wire [IR_W-1:0] ir;
  output wire [RESULT_W-1:0] result;
  input wire map_hit;
  input wire [LEN_W-1:0] map_len;
  input wire map_writable;
  input wire map_lost_on_drop;
  input wire map_clears_lost;
  input wire [TGT_W-1:0] map_target;
  input wire [DR_W-1:0] map_capture;
  output wire upd_accept;
  output wire [TGT_W-1:0] upd_target;
  output wire [PAYLOAD_W-1:0] upd_payload;
  output wire upd_lost_write;
  input wire busy;

  // ---------------------------------------------------------------- TAP states (1149.1 encoding)
  localparam integer TAP_STATE_W = 4;
  localparam [TAP_STATE_W-1:0] TAP_TLR = 4'hF;
  localparam [TAP_STATE_W-1:0] TAP_RTI = 4'hC;
  localparam [TAP_STATE_W-1:0] TAP_SELECT_DR = 4'h7;
  localparam [TAP_STATE_W-1:0] TAP_CAPTURE_DR = 4'h6;
  localparam [TAP_STATE_W-1:0] TAP_SHIFT_DR = 4'h2;
  localparam [TAP_STATE_W-1:0] TAP_EXIT1_DR = 4'h1;
  localparam [TAP_STATE_W-1:0] TAP_PAUSE_DR = 4'h3;
  localparam [TAP_STATE_W-1:0] TAP_EXIT2_DR = 4'h0;
  localparam [TAP_STATE_W-1:0] TAP_UPDATE_DR = 4'h5;
  localparam [TAP_STATE_W-1:0] TAP_SELECT_IR = 4'h4;
  localparam [TAP_STATE_W-1:0] TAP_CAPTURE_IR = 4'hE;
  localparam [TAP_STATE_W-1:0] TAP_SHIFT_IR = 4'hA;
  localparam [TAP_STATE_W-1:0] TAP_EXIT1_IR = 4'h9;
  localparam [TAP_STATE_W-1:0] TAP_PAUSE_IR = 4'hB;
  localparam [TAP_STATE_W-1:0] TAP_EXIT2_IR = 4'h8;
  localparam [TAP_STATE_W-1:0] TAP_UPDATE_IR = 4'hD;

  // ---------------------------------------------------------------- shared DR geometry
  localparam integer BYPASS_LEN = 1;
  localparam [LEN_W-1:0] CNT_SAT = DR_W[LEN_W-1:0];
  localparam [TGT_W-1:0] TGT_NONE = {TGT_W{1'b0}};  // target of a register the core decodes

  // Elaboration checks: 1149.1 requires IDCODE bit 0 to be 1; the DR holds IDCODE and the payload.
  generate
    if (IDCODE[0] != 1'b1) begin : g_bad_idcode
      initial $error("alb_tap: IDCODE bit 0 must be 1");
    end
    if (DR_W < IDCODE_LEN || PAYLOAD_W > DR_W) begin : g_bad_dr_w
      initial $error("alb_tap: DR_W must hold IDCODE and the payload");
    end
  endgenerate

  // ---------------------------------------------------------------- TRST*: asynchronous assert, synchronized release
  wire trst_sync_n;

  alb_rst_sync u_trst_sync (
      .clk(tck),
      .arst_n(trst_n),
      .rst_n(trst_sync_n)
  );

  // ---------------------------------------------------------------- registers
  reg [TAP_STATE_W-1:0] state_reg;
  reg [TAP_STATE_W-1:0] state_next;
  reg tlr_reg;
  reg [IR_W-1:0] ir_shift_reg;
  reg [IR_W-1:0] ir_shift_next;
  reg [IR_W-1:0] ir_reg;
  reg [IR_W-1:0] ir_next;
  reg [DR_W-1:0] dr_reg;
  reg [DR_W-1:0] dr_next;
  reg [LEN_W-1:0] shift_cnt_reg;
  reg [LEN_W-1:0] shift_cnt_next;
  reg [RESULT_W-1:0] result_reg;
  reg [RESULT_W-1:0] result_next;
  reg lost_write_reg;
  reg lost_write_next;
  reg upd_accept_reg;
  wire upd_accept_next;
  reg [TGT_W-1:0] upd_target_reg;
  reg upd_clears_lost_reg;
  reg tdo_reg;
  reg tdo_next;
  reg tdo_en_reg;
  wire tdo_en_next;

  // ---------------------------------------------------------------- state machine
  always @(*) begin
    case (state_reg)
      TAP_TLR:        state_next = tms ? TAP_TLR : TAP_RTI;
      TAP_RTI:        state_next = tms ? TAP_SELECT_DR : TAP_RTI;
      TAP_SELECT_DR:  state_next = tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   state_next = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   state_next = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   state_next = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  state_next = tms ? TAP_SELECT_DR : TAP_RTI;
      TAP_SELECT_IR:  state_next = tms ? TAP_TLR : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   state_next = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   state_next = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   state_next = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:  state_next = tms ? TAP_SELECT_DR : TAP_RTI;
      default:        state_next = TAP_TLR;
    endcase
  end

  wire in_tlr = (state_reg == TAP_TLR);  // synchronous reset of the rest of the TCK domain
  wire in_capture_dr = (state_reg == TAP_CAPTURE_DR);
  wire in_shift_dr = (state_reg == TAP_SHIFT_DR);
  wire in_capture_ir = (state_reg == TAP_CAPTURE_IR);
  wire in_shift_ir = (state_reg == TAP_SHIFT_IR);
  wire in_update_ir = (state_reg == TAP_UPDATE_IR);
  wire entering_update_dr = (state_next == TAP_UPDATE_DR);

  always @(posedge tck or negedge trst_sync_n) begin
    if (!trst_sync_n) begin
      state_reg <= TAP_TLR;
    end else begin
      state_reg <= state_next;
    end
  end

  // High from the edge that enters Test-Logic-Reset, so the crossing sees it before req resets.
  // tlr_next is also the flag's synchronous part alone: the crossing resets req only after it was
  // high at two rising edges in a row, which no TRST* edge can fake.
  assign tlr_next = (state_next == TAP_TLR);

  always @(posedge tck or negedge trst_sync_n) begin
    if (!trst_sync_n) begin
      tlr_reg <= 1'b1;
    end else begin
      tlr_reg <= tlr_next;
    end
  end

  // ---------------------------------------------------------------- instruction register
  always @(*) begin
    ir_shift_next = ir_shift_reg;
    if (in_tlr) begin
      ir_shift_next = IR_CAPTURE;
    end else if (in_capture_ir) begin
      ir_shift_next = IR_CAPTURE;
    end else if (in_shift_ir) begin
      ir_shift_next = {tdi, ir_shift_reg[IR_W-1:1]};
    end
  end

  always @(posedge tck) begin
    ir_shift_reg <= ir_shift_next;
  end

  // Parallel IR changes on the falling edge, in Update-IR, or to IDCODE in Test-Logic-Reset.
  always @(*) begin
    ir_next = ir_reg;
    if (in_tlr) begin
      ir_next = IR_IDCODE;
    end else if (in_update_ir) begin
      ir_next = ir_shift_reg;
    end
  end

  always @(negedge tck or negedge trst_sync_n) begin
    if (!trst_sync_n) begin
      ir_reg <= IR_IDCODE;
    end else begin
      ir_reg <= ir_next;
    end
  end

  // ---------------------------------------------------------------- instruction decode
  // IDCODE and BYPASS are the core's whatever the map says; the map's registers otherwise; every
  // code the map does not claim is BYPASS.
  reg [LEN_W-1:0] sel_len;
  reg [DR_W-1:0] sel_capture;
  reg sel_writable;
  reg sel_lost_on_drop;  // a dropped update sets LOST_WRITE
  reg sel_clears_lost;  // an accepted update clears it
  reg [TGT_W-1:0] sel_target;
  wire [DR_W-1:0] sel_top;  // one-hot: the bit TDI enters
  wire [DR_W-1:0] sel_live;  // bits below the register length

  wire map_selected = map_hit && (ir_reg != IR_IDCODE) && (ir_reg != IR_BYPASS);

  always @(*) begin
    if (ir_reg == IR_IDCODE) begin
      sel_len = IDCODE_LEN[LEN_W-1:0];
      sel_capture = {{(DR_W - IDCODE_LEN) {1'b0}}, IDCODE};
      sel_writable = 1'b0;
      sel_lost_on_drop = 1'b0;
      sel_clears_lost = 1'b0;
      sel_target = TGT_NONE;
    end else if (map_selected) begin
      sel_len = map_len;
      sel_capture = map_capture;
      sel_writable = map_writable;
      sel_lost_on_drop = map_lost_on_drop;
      sel_clears_lost = map_clears_lost;
      sel_target = map_target;
    end else begin  // BYPASS, and every code the map does not claim
      sel_len = BYPASS_LEN[LEN_W-1:0];
      sel_capture = {DR_W{1'b0}};
      sel_writable = 1'b0;
      sel_lost_on_drop = 1'b0;
      sel_clears_lost = 1'b0;
      sel_target = TGT_NONE;
    end
  end

  genvar i;
  generate
    for (i = 0; i < DR_W; i = i + 1) begin : g_sel
      assign sel_top[i]  = (sel_len == i + 1);
      assign sel_live[i] = (sel_len > i);
    end
  endgenerate

  // ---------------------------------------------------------------- shared DR and shift count
  // TDI enters bit len-1 and the register shifts toward bit 0; bits at and above len stay 0.
  wire [DR_W-1:0] dr_shifted = ({1'b0, dr_reg[DR_W-1:1]} & sel_live & ~sel_top) |
      ({DR_W{tdi}} & sel_top);

  always @(*) begin
    dr_next = dr_reg;
    if (in_tlr) begin
      dr_next = {DR_W{1'b0}};
    end else if (in_capture_dr) begin
      dr_next = sel_capture;
    end else if (in_shift_dr) begin
      dr_next = dr_shifted;
    end
  end

  always @(posedge tck) begin
    dr_reg <= dr_next;
  end

  always @(*) begin
    shift_cnt_next = shift_cnt_reg;
    if (in_tlr || in_capture_dr) begin
      shift_cnt_next = {LEN_W{1'b0}};
    end else if (in_shift_dr && shift_cnt_reg != CNT_SAT) begin
      shift_cnt_next = shift_cnt_reg + 1'b1;
    end
  end

  always @(posedge tck) begin
    shift_cnt_reg <= shift_cnt_next;
  end

  wire length_reached = (shift_cnt_reg >= sel_len);
  wire update_writable = entering_update_dr && sel_writable;
  wire update_ok = length_reached && !busy;

  // ---------------------------------------------------------------- result field and LOST_WRITE
  always @(*) begin
    result_next = result_reg;
    lost_write_next = lost_write_reg;
    if (in_tlr) begin
      result_next = RES_OK;
      lost_write_next = 1'b0;
    end else if (update_writable) begin
      if (!length_reached) begin
        result_next = RES_DROPPED_SHORT;
      end else if (busy) begin
        result_next = RES_DROPPED_BUSY;
      end else begin
        result_next = RES_OK;
      end
      if (sel_lost_on_drop && !update_ok) begin
        lost_write_next = 1'b1;
      end else if (sel_clears_lost && update_ok) begin
        lost_write_next = 1'b0;
      end
    end
  end

  always @(posedge tck) begin
    result_reg <= result_next;
    lost_write_reg <= lost_write_next;
  end

  // ---------------------------------------------------------------- config path, TCK side
  // Not reset by TRST*: the crossing's falling-edge load must see flops that TRST* cannot move.
  assign upd_accept_next = update_writable && update_ok;

  always @(posedge tck) begin
    upd_accept_reg <= upd_accept_next;
    upd_target_reg <= sel_target;
    upd_clears_lost_reg <= sel_clears_lost;
  end

  // ---------------------------------------------------------------- TDO, falling edge
  always @(*) begin
    if (in_shift_ir) begin
      tdo_next = ir_shift_reg[0];
    end else if (in_shift_dr) begin
      tdo_next = dr_reg[0];
    end else begin
      tdo_next = 1'b0;
    end
  end

  assign tdo_en_next = in_shift_dr || in_shift_ir;

  always @(negedge tck) begin
    tdo_reg <= tdo_next;
  end

  always @(negedge tck or negedge trst_sync_n) begin
    if (!trst_sync_n) begin
      tdo_en_reg <= 1'b0;
    end else begin
      tdo_en_reg <= tdo_en_next;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign tdo = tdo_reg;
  assign tdo_en = tdo_en_reg;
  assign tlr = tlr_reg;
  assign ir = ir_reg;
  assign result = result_reg;
  assign upd_accept = upd_accept_reg;
  assign upd_target = upd_target_reg;
  assign upd_payload = dr_reg[PAYLOAD_W-1:0];
  assign upd_lost_write = lost_write_reg && !upd_clears_lost_reg;  // a CONFIG bundle carries 0

endmodule
