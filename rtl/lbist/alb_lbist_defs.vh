// Alphecca-LBIST shared definitions: derived widths, codes, states and JTAG register layouts.
// Included inside a module body after its configuration parameters (NUM_CHAINS, MAX_CHAIN_LEN,
// PRPG_W, MISR_W, NUM_DOMAINS, MASK_ENTRIES, CKPT_DEPTH, PATTERN_W). It brings in the JTAG
// definitions shared with the TAP core.

`include "alb_tap_defs.vh"

// Each unit uses only part of this table.
/* verilator lint_off UNUSEDPARAM */

// ---------------------------------------------------------------- derived widths
localparam integer CHAIN_IDX_W = (NUM_CHAINS > 1) ? $clog2(NUM_CHAINS) : 1;
localparam integer DOMAIN_IDX_W = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1;
localparam integer CHAIN_LEN_W = $clog2(MAX_CHAIN_LEN + 1);  // configured length 1..MAX
localparam integer MEAS_LEN_W = $clog2(MAX_CHAIN_LEN + 17);  // measured length 0..MAX+16
localparam integer CKPT_IDX_W = (CKPT_DEPTH > 1) ? $clog2(CKPT_DEPTH) : 1;
localparam integer MASK_IDX_W = (MASK_ENTRIES > 1) ? $clog2(MASK_ENTRIES) : 1;

// ---------------------------------------------------------------- small fixed widths
localparam integer STATE_W = 4;
localparam integer VERDICT_W = 2;
localparam integer ERR_W = 4;
localparam integer ACC_W = 4;
localparam integer DIV_W = 4;  // shift divider = field + 1 (1..16)
localparam integer KLOG_W = 4;  // checkpoint interval 2^k, k = 0..15
localparam integer SETTLE_W = 2;  // SE settle = field + 1 (1..4 cycles)
localparam integer TGT_W = 3;
localparam integer NUM_TGT = 6;  // crossing targets, one write strobe each
localparam integer MASK_OP_W = 2;
localparam integer DIAG_IDX_W = 8;
localparam integer DIAG_CLASS_W = 2;
localparam integer DIAG_NUM_W = 6;

// ---------------------------------------------------------------- IR codes of the block's map (IDCODE, BYPASS: alb_tap_defs.vh)
localparam [IR_W-1:0] IR_CONFIG = 5'h08;
localparam [IR_W-1:0] IR_MASK = 5'h09;
localparam [IR_W-1:0] IR_EXPECT = 5'h0A;
localparam [IR_W-1:0] IR_CONTROL = 5'h0B;
localparam [IR_W-1:0] IR_STATUS = 5'h0C;
localparam [IR_W-1:0] IR_DIAG = 5'h0D;
localparam [IR_W-1:0] IR_CHAINLEN = 5'h0E;

// ---------------------------------------------------------------- crossing targets
localparam [TGT_W-1:0] TGT_CONFIG = 3'd0;
localparam [TGT_W-1:0] TGT_MASK = 3'd1;
localparam [TGT_W-1:0] TGT_EXPECT = 3'd2;
localparam [TGT_W-1:0] TGT_CONTROL = 3'd3;
localparam [TGT_W-1:0] TGT_DIAG = 3'd4;
localparam [TGT_W-1:0] TGT_CHAINLEN = 3'd5;

// ---------------------------------------------------------------- run states (STATUS.state)
localparam [STATE_W-1:0] ST_IDLE = 4'd0;
localparam [STATE_W-1:0] ST_CHECK = 4'd1;
localparam [STATE_W-1:0] ST_FLUSH_PRE = 4'd2;
localparam [STATE_W-1:0] ST_LOAD = 4'd3;
localparam [STATE_W-1:0] ST_CAPTURE = 4'd4;
localparam [STATE_W-1:0] ST_SHIFT = 4'd5;
localparam [STATE_W-1:0] ST_FLUSH_POST = 4'd6;
localparam [STATE_W-1:0] ST_COMPARE = 4'd7;
localparam [STATE_W-1:0] ST_DONE = 4'd8;
localparam [STATE_W-1:0] ST_ABORT = 4'd9;

// ---------------------------------------------------------------- verdict
localparam [VERDICT_W-1:0] VERDICT_NONE = 2'd0;
localparam [VERDICT_W-1:0] VERDICT_PASS = 2'd1;
localparam [VERDICT_W-1:0] VERDICT_FAIL = 2'd2;
localparam [VERDICT_W-1:0] VERDICT_ERROR = 2'd3;

// ---------------------------------------------------------------- error codes (STATUS.err_code); also the per-chain flush code
localparam [ERR_W-1:0] ERR_NONE = 4'd0;
localparam [ERR_W-1:0] ERR_ZERO_PATTERNS = 4'd1;
localparam [ERR_W-1:0] ERR_BAD_CHAIN_LEN = 4'd2;
localparam [ERR_W-1:0] ERR_ZERO_SEED = 4'd3;
localparam [ERR_W-1:0] ERR_BAD_POLY = 4'd4;
localparam [ERR_W-1:0] ERR_BAD_CKPT = 4'd5;
localparam [ERR_W-1:0] ERR_ACCESS = 4'd6;
localparam [ERR_W-1:0] ERR_STUCK0 = 4'd7;
localparam [ERR_W-1:0] ERR_STUCK1 = 4'd8;
localparam [ERR_W-1:0] ERR_INVERTED = 4'd9;
localparam [ERR_W-1:0] ERR_LONG = 4'd10;
localparam [ERR_W-1:0] ERR_BAD_SEQUENCE = 4'd11;
localparam [ERR_W-1:0] ERR_SHORT = 4'd12;
localparam [ERR_W-1:0] ERR_ABORTED = 4'd13;

localparam ERR_PHASE_PRE = 1'b0;
localparam ERR_PHASE_POST = 1'b1;

// ---------------------------------------------------------------- access flags (STATUS.access, sticky, cleared by an applied CONFIG)
localparam integer ACC_LOST_WRITE = 0;
localparam integer ACC_WRITE_BUSY = 1;
localparam integer ACC_MASK_FULL = 2;
localparam integer ACC_TAP_RESET = 3;

// ---------------------------------------------------------------- MASK ops
localparam [MASK_OP_W-1:0] MASK_OP_NOP = 2'd0;
localparam [MASK_OP_W-1:0] MASK_OP_ADD = 2'd1;
localparam [MASK_OP_W-1:0] MASK_OP_CLEAR = 2'd2;

// ---------------------------------------------------------------- DIAG item classes (index [7:6]); index [5:0] is the number
localparam [DIAG_CLASS_W-1:0] DIAG_CLASS_CHAIN = 2'd0;
localparam [DIAG_CLASS_W-1:0] DIAG_CLASS_CKPT = 2'd1;
localparam [DIAG_CLASS_W-1:0] DIAG_CLASS_FINAL = 2'd2;

// ---------------------------------------------------------------- CONFIG DR (update layout, LSB shifted first)
localparam integer CFG_PATTERNS_LSB = 0;
localparam integer CFG_SEED_LSB = CFG_PATTERNS_LSB + PATTERN_W;
localparam integer CFG_POLY_LSB = CFG_SEED_LSB + PRPG_W;
localparam integer CFG_CHAIN_LEN_LSB = CFG_POLY_LSB + PRPG_W;
localparam integer CFG_DIV_LSB = CFG_CHAIN_LEN_LSB + CHAIN_LEN_W;
localparam integer CFG_KLOG_LSB = CFG_DIV_LSB + DIV_W;
localparam integer CFG_SETTLE_LSB = CFG_KLOG_LSB + KLOG_W;
localparam integer CFG_LEN = CFG_SETTLE_LSB + SETTLE_W;

// ---------------------------------------------------------------- MASK DR
localparam integer MASK_OP_LSB = 0;
localparam integer MASK_CHAIN_LSB = MASK_OP_LSB + MASK_OP_W;
localparam integer MASK_FIRST_LSB = MASK_CHAIN_LSB + CHAIN_IDX_W;
localparam integer MASK_LAST_LSB = MASK_FIRST_LSB + PATTERN_W;
localparam integer MASK_LEN = MASK_LAST_LSB + PATTERN_W;

// ---------------------------------------------------------------- EXPECT DR
localparam integer EXP_FINAL_BIT = 0;  // 1: final signature, 0: checkpoint EXP_INDEX
localparam integer EXP_INDEX_LSB = 1;
localparam integer EXP_SIG_LSB = EXP_INDEX_LSB + CKPT_IDX_W;
localparam integer EXP_LEN = EXP_SIG_LSB + MISR_W;

// ---------------------------------------------------------------- CHAINLEN DR
// Expected length of one chain; 0 means the configured length L. An applied CONFIG sets every
// entry to 0.
localparam integer CLEN_CHAIN_LSB = 0;
localparam integer CLEN_LEN_LSB = CLEN_CHAIN_LSB + CHAIN_IDX_W;
localparam integer CLEN_LEN = CLEN_LEN_LSB + CHAIN_LEN_W;

// ---------------------------------------------------------------- CONTROL DR
localparam integer CTL_RUN_BIT = 0;
localparam integer CTL_STOP_BIT = 1;
localparam integer CTL_CLEAR_BIT = 2;
localparam integer CTL_LEN = 3;

// ---------------------------------------------------------------- DIAG DR (update: index; capture: result, echo, data)
localparam integer DIAG_INDEX_LSB = 0;
localparam integer DIAG_DATA_W = MISR_W + 1;  // signature and valid bit, or chain item
localparam integer DIAG_ECHO_LSB = RESULT_W;
localparam integer DIAG_DATA_LSB = DIAG_ECHO_LSB + DIAG_IDX_W;
localparam integer DIAG_LEN = DIAG_DATA_LSB + DIAG_DATA_W;
// chain item inside the data field
localparam integer DITEM_LEN_LSB = 0;
localparam integer DITEM_CODE_LSB = MEAS_LEN_W;
// checkpoint and final items: signature [MISR_W-1:0], valid at bit MISR_W
localparam integer DITEM_VALID_BIT = MISR_W;

// ---------------------------------------------------------------- status word (clk side, crosses as the snapshot)
localparam integer SW_STATE_LSB = 0;
localparam integer SW_VERDICT_LSB = SW_STATE_LSB + STATE_W;
localparam integer SW_ERR_CODE_LSB = SW_VERDICT_LSB + VERDICT_W;
localparam integer SW_ERR_CHAIN_LSB = SW_ERR_CODE_LSB + ERR_W;
localparam integer SW_ERR_PHASE_BIT = SW_ERR_CHAIN_LSB + CHAIN_IDX_W;
localparam integer SW_FAIL_FINAL_BIT = SW_ERR_PHASE_BIT + 1;
localparam integer SW_FAIL_CKPT_LSB = SW_FAIL_FINAL_BIT + 1;
localparam integer SW_WIN_FIRST_LSB = SW_FAIL_CKPT_LSB + CKPT_IDX_W;
localparam integer SW_WIN_LAST_LSB = SW_WIN_FIRST_LSB + PATTERN_W;
localparam integer SW_ACCESS_LSB = SW_WIN_LAST_LSB + PATTERN_W;
localparam integer SW_STAT_W = SW_ACCESS_LSB + ACC_W;  // the part STATUS captures
localparam integer SW_DIAG_IDX_LSB = SW_STAT_W;
localparam integer SW_DIAG_DATA_LSB = SW_DIAG_IDX_LSB + DIAG_IDX_W;
localparam integer STATUS_WORD_W = SW_DIAG_DATA_LSB + DIAG_DATA_W;

// ---------------------------------------------------------------- STATUS DR (capture): result, status word fields, progress
localparam integer STAT_FIELDS_LSB = RESULT_W;  // status word [SW_STAT_W-1:0] starts here
localparam integer STAT_PROGRESS_LSB = STAT_FIELDS_LSB + SW_STAT_W;
localparam integer STAT_LEN = STAT_PROGRESS_LSB + PATTERN_W;

// ---------------------------------------------------------------- crossing bundle
localparam integer PAYLOAD_W = CFG_LEN;  // longest written register (checked in alb_lbist)

// ---------------------------------------------------------------- flush (chain integrity)
localparam integer FLUSH_POL_PASSES = (NUM_CHAINS > 1) ? $clog2(NUM_CHAINS) : 0;
localparam integer FLUSH_ZERO_SHIFTS = MAX_CHAIN_LEN + 16;
localparam integer FLUSH_PASS0_SHIFTS = MAX_CHAIN_LEN + 2 + 16;
localparam integer FLUSH_POL_SHIFTS = MAX_CHAIN_LEN + 2 + 8;  // each polarity pass
localparam integer FLUSH_CHECK_BITS = 8;
localparam integer FLUSH_SHIFTS = FLUSH_ZERO_SHIFTS + FLUSH_PASS0_SHIFTS +
    FLUSH_POL_PASSES * FLUSH_POL_SHIFTS;
localparam integer FLUSH_CNT_W = $clog2(FLUSH_SHIFTS + 1);

// ---------------------------------------------------------------- timing
localparam integer CONTROL_LATENCY_MAX = 8;  // clk cycles, Update-DR to sequencer strobe
localparam integer ABORT_CYCLES_MAX = 8;  // clk cycles, STOP strobe to IDLE

/* verilator lint_on UNUSEDPARAM */

// ---------------------------------------------------------------- MISR feedback polynomial, x^W implicit
// Primitive: 32 bits x^32+x^22+x^2+x+1 (Xilinx XAPP052, table 3, taps 32,22,2,1);
// 64 bits x^64+x^4+x^3+x+1 (reciprocal of XAPP052's 64,63,61,60). Other widths are not shipped.
/* verilator lint_off UNUSEDPARAM */
localparam [63:0] MISR_POLY_64 = 64'h0000_0000_0000_001B;
localparam [63:0] MISR_POLY_32 = 64'h0000_0000_0040_0007;
localparam [MISR_W-1:0] MISR_POLY = (MISR_W == 64) ? MISR_POLY_64[MISR_W-1:0] :
    MISR_POLY_32[MISR_W-1:0];
/* verilator lint_on UNUSEDPARAM */
