// MBIST register map for the TAP core (TCK domain, combinational): which instructions select a
// private register, its length, how an update is handled, and its Capture-DR value.

module alb_mbist_regmap #(
    parameter integer NUM_MEMS = 4,
    parameter integer ADDR_W = 12,
    parameter integer DATA_W = 32,
    parameter integer ROW_W = 9,
    parameter integer SPARE_ROWS_MAX = 2,
    parameter integer SPARE_IOS_MAX = 1,
    parameter integer USER_ELEMENTS = 16,
    parameter integer FAIL_LOG_DEPTH = 16,
    parameter integer DR_W = 92
) (
    ir,
    result,
    tck_status_word,
    tck_progress,
    map_hit,
    map_len,
    map_writable,
    map_lost_on_drop,
    map_clears_lost,
    map_target,
    map_capture
);

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  localparam integer LEN_W = $clog2(DR_W + 1);

  // A register's length is the longer of its update and capture layouts.
  localparam integer CONFIG_LEN = (CFG_LEN > RESULT_W) ? CFG_LEN : RESULT_W;
  localparam integer ALGO_LEN = (ALG_LEN > RESULT_W) ? ALG_LEN : RESULT_W;
  localparam integer CONTROL_LEN = (CTL_LEN > RESULT_W) ? CTL_LEN : RESULT_W;
  localparam integer DIAG_DR_LEN = (DIAG_LEN > DIAG_UPD_LEN) ? DIAG_LEN : DIAG_UPD_LEN;
  localparam integer REPAIR_DR_LEN = (REP_LEN > REP_UPD_LEN) ? REP_LEN : REP_UPD_LEN;
  localparam integer DIAG_CAP_W = SW_REP_IDX_LSB - SW_DIAG_IDX_LSB;  // echo and item data
  localparam integer REP_CAP_W = STATUS_WORD_W - SW_REP_IDX_LSB;  // echo, register, unverified

  input wire [IR_W-1:0] ir;
  input wire [RESULT_W-1:0] result;
  input wire [STATUS_WORD_W-1:0] tck_status_word;
  input wire [PROGRESS_W-1:0] tck_progress;
  output reg map_hit;
  output reg [LEN_W-1:0] map_len;
  output reg map_writable;
  output reg map_lost_on_drop;  // CONFIG, ALGO, REPAIR: a dropped update sets LOST_WRITE
  output reg map_clears_lost;  // CONFIG: an accepted update clears it
  output reg [TGT_W-1:0] map_target;
  output reg [DR_W-1:0] map_capture;

  always @* begin
    map_hit = 1'b1;
    map_len = {LEN_W{1'b0}};
    map_writable = 1'b0;
    map_lost_on_drop = 1'b0;
    map_clears_lost = 1'b0;
    map_target = TGT_CONFIG;
    map_capture = {DR_W{1'b0}};
    map_capture[RESULT_W-1:0] = result;
    case (ir)
      IR_CONFIG: begin
        map_len = CONFIG_LEN[LEN_W-1:0];
        map_writable = 1'b1;
        map_lost_on_drop = 1'b1;
        map_clears_lost = 1'b1;
        map_target = TGT_CONFIG;
      end
      IR_ALGO: begin
        map_len = ALGO_LEN[LEN_W-1:0];
        map_writable = 1'b1;
        map_lost_on_drop = 1'b1;
        map_target = TGT_ALGO;
      end
      IR_CONTROL: begin
        map_len = CONTROL_LEN[LEN_W-1:0];
        map_writable = 1'b1;
        map_target = TGT_CONTROL;
      end
      IR_STATUS: begin
        map_len = STAT_LEN[LEN_W-1:0];
        map_capture = {DR_W{1'b0}};
        map_capture[STAT_LEN-1:0] = {tck_progress, tck_status_word[SW_STAT_W-1:0], result};
      end
      IR_DIAG: begin
        map_len = DIAG_DR_LEN[LEN_W-1:0];
        map_writable = 1'b1;
        map_target = TGT_DIAG;
        map_capture = {DR_W{1'b0}};
        map_capture[DIAG_LEN-1:0] = {tck_status_word[SW_DIAG_IDX_LSB+:DIAG_CAP_W], result};
      end
      IR_REPAIR: begin
        map_len = REPAIR_DR_LEN[LEN_W-1:0];
        map_writable = 1'b1;
        map_lost_on_drop = 1'b1;
        map_target = TGT_REPAIR;
        map_capture = {DR_W{1'b0}};
        map_capture[REP_LEN-1:0] = {tck_status_word[SW_REP_IDX_LSB+:REP_CAP_W], result};
      end
      default: begin  // IDCODE, BYPASS and every code this map does not claim: the core's
        map_hit = 1'b0;
      end
    endcase
  end

endmodule
