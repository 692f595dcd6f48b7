// LBIST register map for the TAP core (TCK domain, combinational): which instructions select a
// private register, its length, how an update is handled, and its Capture-DR value.

module alb_lbist_regmap #(
    parameter integer NUM_CHAINS = 32,
    parameter integer MAX_CHAIN_LEN = 1024,
    parameter integer PRPG_W = 64,
    parameter integer MISR_W = 64,
    parameter integer NUM_DOMAINS = 4,
    parameter integer MASK_ENTRIES = 32,
    parameter integer CKPT_DEPTH = 16,
    parameter integer PATTERN_W = 16,
    parameter integer DR_W = 165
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

  `include "alb_lbist_defs.vh"

  localparam integer LEN_W = $clog2(DR_W + 1);

  input wire [IR_W-1:0] ir;
  input wire [RESULT_W-1:0] result;
  input wire [STATUS_WORD_W-1:0] tck_status_word;
  input wire [PATTERN_W-1:0] tck_progress;
  output reg map_hit;
  output reg [LEN_W-1:0] map_len;
  output reg map_writable;
  output reg map_lost_on_drop;  // CONFIG, MASK, EXPECT, CHAINLEN: a dropped update sets LOST_WRITE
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
        map_len = CFG_LEN[LEN_W-1:0];
        map_writable = 1'b1;
        map_lost_on_drop = 1'b1;
        map_clears_lost = 1'b1;
        map_target = TGT_CONFIG;
      end
      IR_MASK: begin
        map_len = MASK_LEN[LEN_W-1:0];
        map_writable = 1'b1;
        map_lost_on_drop = 1'b1;
        map_target = TGT_MASK;
      end
      IR_EXPECT: begin
        map_len = EXP_LEN[LEN_W-1:0];
        map_writable = 1'b1;
        map_lost_on_drop = 1'b1;
        map_target = TGT_EXPECT;
      end
      IR_CHAINLEN: begin
        map_len = CLEN_LEN[LEN_W-1:0];
        map_writable = 1'b1;
        map_lost_on_drop = 1'b1;
        map_target = TGT_CHAINLEN;
      end
      IR_CONTROL: begin
        map_len = CTL_LEN[LEN_W-1:0];
        map_writable = 1'b1;
        map_target = TGT_CONTROL;
      end
      IR_STATUS: begin
        map_len = STAT_LEN[LEN_W-1:0];
        map_capture[STAT_LEN-1:0] = {tck_progress, tck_status_word[SW_STAT_W-1:0], result};
      end
      IR_DIAG: begin
        map_len = DIAG_LEN[LEN_W-1:0];
        map_writable = 1'b1;
        map_target = TGT_DIAG;
        map_capture[DIAG_LEN-1:0] = {tck_status_word[STATUS_WORD_W-1:SW_STAT_W], result};
      end
      default: begin  // IDCODE, BYPASS and every code this map does not claim: the core's
        map_hit = 1'b0;
      end
    endcase
  end

endmodule
