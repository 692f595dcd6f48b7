// Alphecca-MBIST shared definitions: derived widths, codes, states, element and record layouts and
// the JTAG register layouts. Included inside a module body after alb_tap_defs.vh and after the
// configuration parameters NUM_MEMS, ADDR_W, DATA_W, ROW_W, SPARE_ROWS_MAX, SPARE_IOS_MAX,
// USER_ELEMENTS and FAIL_LOG_DEPTH (the maxima over the configuration's SRAMs).

// Each unit uses only part of this table.
/* verilator lint_off UNUSEDPARAM */

// ---------------------------------------------------------------- fixed sizes
localparam integer MAX_OPS = 8;  // operations per March element
localparam integer FIFO_DEPTH = 8;  // fail records per collar
localparam integer GEOM_W = 8;  // one field of a per-SRAM geometry vector
localparam integer PAUSE_MAX = 24;  // pause of 2^p cycles, p = 0..24

// ---------------------------------------------------------------- derived widths
localparam integer MEM_IDX_W = (NUM_MEMS > 1) ? $clog2(NUM_MEMS) : 1;
localparam integer IO_W = (DATA_W > 1) ? $clog2(DATA_W) : 1;  // IO index
localparam integer CNT_W = ADDR_W;  // address counter, spans the largest SRAM
localparam integer USER_IDX_W = (USER_ELEMENTS > 1) ? $clog2(USER_ELEMENTS) : 1;
localparam integer LOG_IDX_W = (FAIL_LOG_DEPTH > 1) ? $clog2(FAIL_LOG_DEPTH) : 1;
localparam integer LOG_CNT_W = $clog2(FAIL_LOG_DEPTH + 1);
localparam integer BG_IDX_MAX = IO_W;  // backgrounds b0..b_log2(DATA_W)

// ---------------------------------------------------------------- small fixed widths
localparam integer OP_IDX_W = 3;
localparam integer ELEM_IDX_W = 4;  // element index within the algorithm (user table up to 16)
localparam integer CREDIT_W = 4;  // 0..FIFO_DEPTH
localparam integer FAIL_CNT_W = 16;  // saturating fail counters
localparam integer RUN_CNT_W = 8;
localparam integer SEQ_W = 16;  // fail record sequence number within a run
localparam integer PAUSE_W = 5;
localparam integer PAUSE_CNT_W = PAUSE_MAX + 1;
localparam integer BG_W = 3;
localparam integer ALGO_W = 3;
localparam integer MODE_W = 2;
localparam integer STATE_W = 4;
localparam integer VERDICT_W = 3;
localparam integer ERR_W = 4;
localparam integer ACC_W = 7;
localparam integer RSTAT_W = 3;
localparam integer PROGRESS_W = 8;  // March elements completed in the run
localparam integer TGT_W = 3;
localparam integer NUM_TGT = 5;
localparam integer ALGO_OP_W = 2;
localparam integer DIAG_IDX_W = 8;
localparam integer DIAG_CLASS_W = 3;
localparam integer DIAG_NUM_W = 5;

// ---------------------------------------------------------------- IR codes of the block's map
localparam [IR_W-1:0] IR_CONFIG = 5'h08;
localparam [IR_W-1:0] IR_ALGO = 5'h09;
localparam [IR_W-1:0] IR_CONTROL = 5'h0B;
localparam [IR_W-1:0] IR_STATUS = 5'h0C;
localparam [IR_W-1:0] IR_DIAG = 5'h0D;
localparam [IR_W-1:0] IR_REPAIR = 5'h0E;

// ---------------------------------------------------------------- crossing targets (one strobe each)
localparam [TGT_W-1:0] TGT_CONFIG = 3'd0;
localparam [TGT_W-1:0] TGT_ALGO = 3'd1;
localparam [TGT_W-1:0] TGT_CONTROL = 3'd2;
localparam [TGT_W-1:0] TGT_DIAG = 3'd3;
localparam [TGT_W-1:0] TGT_REPAIR = 3'd4;

// ---------------------------------------------------------------- algorithms (CONFIG.algo)
localparam [ALGO_W-1:0] ALGO_MATS_PLUS = 3'd0;
localparam [ALGO_W-1:0] ALGO_MARCH_C_MINUS = 3'd1;
localparam [ALGO_W-1:0] ALGO_MARCH_SS = 3'd2;
localparam [ALGO_W-1:0] ALGO_MARCH_LR = 3'd3;
localparam [ALGO_W-1:0] ALGO_RETENTION = 3'd4;
localparam [ALGO_W-1:0] ALGO_USER = 3'd5;  // 6 and 7 are BAD_ALGO

// ---------------------------------------------------------------- backgrounds (CONFIG.bg, op bus)
// 0..BG_IDX_MAX: b0 (all zeros) or b_k with bit i = (i >> (k - 1)) & 1; 7: physical checkerboard.
localparam [BG_W-1:0] BG_CHECKER = 3'd7;

// ---------------------------------------------------------------- run modes and log modes
localparam [MODE_W-1:0] MODE_TEST = 2'd0;
localparam [MODE_W-1:0] MODE_ANALYZE = 2'd1;
localparam [MODE_W-1:0] MODE_REPAIR = 2'd2;
localparam [MODE_W-1:0] MODE_VERIFY = 2'd3;
localparam LOG_FIRST = 1'b0;
localparam LOG_ALL = 1'b1;
localparam PASS_TEST = 1'b0;
localparam PASS_VERIFY = 1'b1;
localparam SOURCE_TAP = 1'b0;
localparam SOURCE_POWER_UP = 1'b1;

// ---------------------------------------------------------------- run states (STATUS.state)
localparam [STATE_W-1:0] ST_IDLE = 4'd0;
localparam [STATE_W-1:0] ST_CHECK = 4'd1;
localparam [STATE_W-1:0] ST_TEST = 4'd2;  // op issue, test (or analysis) pass
localparam [STATE_W-1:0] ST_DRAIN = 4'd3;
localparam [STATE_W-1:0] ST_APPLY = 4'd4;
localparam [STATE_W-1:0] ST_VERIFY = 4'd5;  // op issue, verify pass
localparam [STATE_W-1:0] ST_DONE = 4'd6;
localparam [STATE_W-1:0] ST_ABORT = 4'd7;

// ---------------------------------------------------------------- verdict
localparam [VERDICT_W-1:0] VERDICT_NONE = 3'd0;
localparam [VERDICT_W-1:0] VERDICT_PASS = 3'd1;
localparam [VERDICT_W-1:0] VERDICT_FAIL = 3'd2;
localparam [VERDICT_W-1:0] VERDICT_REPAIRED = 3'd3;
localparam [VERDICT_W-1:0] VERDICT_ERROR = 3'd4;

// ---------------------------------------------------------------- error codes (STATUS.err_code)
localparam [ERR_W-1:0] ERR_NONE = 4'd0;
localparam [ERR_W-1:0] ERR_NO_MEMS = 4'd1;
localparam [ERR_W-1:0] ERR_EMPTY_USER = 4'd2;
localparam [ERR_W-1:0] ERR_BAD_BG = 4'd3;
localparam [ERR_W-1:0] ERR_BAD_ALGO = 4'd4;
localparam [ERR_W-1:0] ERR_BAD_PAUSE = 4'd5;
localparam [ERR_W-1:0] ERR_BAD_MODE = 4'd6;
localparam [ERR_W-1:0] ERR_ACCESS = 4'd7;
localparam [ERR_W-1:0] ERR_ABORTED = 4'd8;

// ---------------------------------------------------------------- access flags (sticky, cleared by an applied CONFIG)
localparam integer ACC_LOST_WRITE = 0;
localparam integer ACC_WRITE_BUSY = 1;
localparam integer ACC_TAP_RESET = 2;
localparam integer ACC_RUN_IGNORED = 3;
localparam integer ACC_BAD_CONTROL = 4;
localparam integer ACC_BAD_APPLY = 5;
localparam integer ACC_BAD_REPAIR = 6;

// ---------------------------------------------------------------- per-SRAM repair status
localparam [RSTAT_W-1:0] RS_NONE = 3'd0;  // not analysed or verified in this run
localparam [RSTAT_W-1:0] RS_CLEAN = 3'd1;
localparam [RSTAT_W-1:0] RS_REPAIRABLE = 3'd2;
localparam [RSTAT_W-1:0] RS_REPAIRED = 3'd3;
localparam [RSTAT_W-1:0] RS_UNREPAIRABLE = 3'd4;
localparam [RSTAT_W-1:0] RS_VERIFY_FAIL = 3'd5;
localparam [RSTAT_W-1:0] RS_NO_SPARES = 3'd6;

// ---------------------------------------------------------------- March element (algorithm table entry)
// op j at ELEM_OPS_LSB + 2j: bit 0 write (1) or read (0), bit 1 data d. A pause element has
// ELEM_PAUSE_BIT set and p in the ops field's low PAUSE_W bits; its order and op count are 0.
localparam integer ELEM_PAUSE_BIT = 0;
localparam integer ELEM_DOWN_BIT = 1;  // address order: 0 up (also for the any-order elements), 1 down
localparam integer ELEM_NOPS_LSB = 2;  // operations - 1
localparam integer ELEM_OPS_LSB = ELEM_NOPS_LSB + OP_IDX_W;
localparam integer ELEM_P_LSB = ELEM_OPS_LSB;
localparam integer ELEM_W = ELEM_OPS_LSB + 2 * MAX_OPS;
localparam integer OPF_WRITE_BIT = 0;
localparam integer OPF_DATA_BIT = 1;

// ---------------------------------------------------------------- fail record, as a collar keeps it (FIFO, first fails)
localparam integer FREC_PASS_BIT = 0;
localparam integer FREC_ADDR_LSB = FREC_PASS_BIT + 1;  // logical address {row, column} of that SRAM
localparam integer FREC_VEC_LSB = FREC_ADDR_LSB + ADDR_W;  // expected XOR read, X or Z read as 1
localparam integer FREC_ELEM_LSB = FREC_VEC_LSB + DATA_W;
localparam integer FREC_OP_LSB = FREC_ELEM_LSB + ELEM_IDX_W;
localparam integer FREC_BG_LSB = FREC_OP_LSB + OP_IDX_W;
localparam integer FREC_W = FREC_BG_LSB + BG_W;

// ---------------------------------------------------------------- fail log entry
localparam integer LOG_MEM_LSB = 0;
localparam integer LOG_REC_LSB = LOG_MEM_LSB + MEM_IDX_W;
localparam integer LOG_SEQ_LSB = LOG_REC_LSB + FREC_W;
localparam integer LOG_W = LOG_SEQ_LSB + SEQ_W;

// ---------------------------------------------------------------- repair word (per SRAM, the maxima's layout)
// apply, then per spare row {en, row}, then per spare IO {en, IO}, en at each slot's LSB. Slots
// past an SRAM's own spare counts must be 0 in a written word.
localparam integer RW_APPLY_BIT = 0;
localparam integer RW_SLOT_EN_BIT = 0;  // within a slot
localparam integer RW_SLOT_VALUE_LSB = RW_SLOT_EN_BIT + 1;  // the row or IO above it
localparam integer RW_ROW_SLOT_W = 1 + ROW_W;
localparam integer RW_ROWS_LSB = 1;
localparam integer RW_IO_SLOT_W = 1 + IO_W;
localparam integer RW_IOS_LSB = RW_ROWS_LSB + SPARE_ROWS_MAX * RW_ROW_SLOT_W;
localparam integer RWORD_W = RW_IOS_LSB + SPARE_IOS_MAX * RW_IO_SLOT_W;

// ---------------------------------------------------------------- CONFIG DR (update)
localparam integer CFG_ALGO_LSB = 0;
localparam integer CFG_MEM_EN_LSB = CFG_ALGO_LSB + ALGO_W;
localparam integer CFG_BG_LSB = CFG_MEM_EN_LSB + NUM_MEMS;
localparam integer CFG_BG_SET_BIT = CFG_BG_LSB + BG_W;
localparam integer CFG_ROW_FAST_BIT = CFG_BG_SET_BIT + 1;
localparam integer CFG_PAUSE_LSB = CFG_ROW_FAST_BIT + 1;
localparam integer CFG_MODE_LSB = CFG_PAUSE_LSB + PAUSE_W;
localparam integer CFG_LOG_ALL_BIT = CFG_MODE_LSB + MODE_W;
localparam integer CFG_LEN = CFG_LOG_ALL_BIT + 1;

// ---------------------------------------------------------------- ALGO DR (update)
localparam [ALGO_OP_W-1:0] ALGO_OP_NOP = 2'd0;
localparam [ALGO_OP_W-1:0] ALGO_OP_WRITE = 2'd1;  // element `index`; with `last`, n = index + 1
localparam [ALGO_OP_W-1:0] ALGO_OP_CLEAR = 2'd2;  // n = 0
localparam integer ALG_OP_LSB = 0;
localparam integer ALG_INDEX_LSB = ALG_OP_LSB + ALGO_OP_W;
localparam integer ALG_LAST_BIT = ALG_INDEX_LSB + USER_IDX_W;
localparam integer ALG_ELEM_LSB = ALG_LAST_BIT + 1;
localparam integer ALG_LEN = ALG_ELEM_LSB + ELEM_W;

// ---------------------------------------------------------------- CONTROL DR (update): one command per write
localparam integer CTL_RUN_BIT = 0;
localparam integer CTL_STOP_BIT = 1;
localparam integer CTL_CLEAR_BIT = 2;
localparam integer CTL_APPLY_BIT = 3;
localparam integer CTL_LEN = 4;

// ---------------------------------------------------------------- DIAG DR
// update: item index, POP request naming the head record by run count and sequence number
localparam integer DIAG_INDEX_LSB = 0;
localparam integer DIAG_POP_BIT = DIAG_INDEX_LSB + DIAG_IDX_W;
localparam integer DIAG_POP_RUN_LSB = DIAG_POP_BIT + 1;
localparam integer DIAG_POP_SEQ_LSB = DIAG_POP_RUN_LSB + RUN_CNT_W;
localparam integer DIAG_UPD_LEN = DIAG_POP_SEQ_LSB + SEQ_W;
// item classes (index [7:5]); index [4:0] is the number
localparam [DIAG_CLASS_W-1:0] DIAG_CLASS_LOG = 3'd0;  // k-th record from the log head
localparam [DIAG_CLASS_W-1:0] DIAG_CLASS_COUNT = 3'd1;  // SRAM n: fail counts per pass
localparam [DIAG_CLASS_W-1:0] DIAG_CLASS_FIRST = 3'd2;  // 2n + pass: SRAM n's first fail of that pass
localparam [DIAG_CLASS_W-1:0] DIAG_CLASS_SOLUTION = 3'd3;  // SRAM n: BIRA solution
// item data layouts, each from bit 0 of the data field
localparam integer DLOG_VALID_BIT = 0;
localparam integer DLOG_ENTRY_LSB = 1;  // log entry {seq, record, mem}
localparam integer DLOG_RUN_LSB = DLOG_ENTRY_LSB + LOG_W;
localparam integer DLOG_W = DLOG_RUN_LSB + RUN_CNT_W;
localparam integer DCNT_TEST_LSB = 0;
localparam integer DCNT_VERIFY_LSB = FAIL_CNT_W;
localparam integer DCNT_W = 2 * FAIL_CNT_W;
localparam integer DFIRST_VALID_BIT = 0;
localparam integer DFIRST_REC_LSB = 1;
localparam integer DFIRST_W = 1 + FREC_W;
localparam integer DSOL_VALID_BIT = 0;  // analysis ran and the solution is still valid
localparam integer DSOL_FOUND_BIT = 1;  // a repair exists (empty when the raw array passed)
localparam integer DSOL_WORD_LSB = 2;
localparam integer DSOL_W = DSOL_WORD_LSB + RWORD_W;
localparam integer DITEM_W = DLOG_W;  // the longest item
// capture: result, index echo, item data
localparam integer DIAG_ECHO_LSB = RESULT_W;
localparam integer DIAG_DATA_LSB = DIAG_ECHO_LSB + DIAG_IDX_W;
localparam integer DIAG_LEN = DIAG_DATA_LSB + DITEM_W;

// ---------------------------------------------------------------- REPAIR DR
// update: SRAM index, write flag, repair word; capture: result, index echo, register, unverified
localparam integer REP_MEM_LSB = 0;
localparam integer REP_WRITE_BIT = REP_MEM_LSB + MEM_IDX_W;
localparam integer REP_WORD_LSB = REP_WRITE_BIT + 1;
localparam integer REP_UPD_LEN = REP_WORD_LSB + RWORD_W;
localparam integer REP_ECHO_LSB = RESULT_W;
localparam integer REP_REG_LSB = REP_ECHO_LSB + MEM_IDX_W;
localparam integer REP_UNVERIFIED_BIT = REP_REG_LSB + RWORD_W;
localparam integer REP_LEN = REP_UNVERIFIED_BIT + 1;

// ---------------------------------------------------------------- status word (clk side, crosses as the snapshot)
// per-SRAM status, SRAM n at SW_MEM_LSB + n * MSTAT_W
localparam integer MSTAT_FAILED_BIT = 0;
localparam integer MSTAT_RSTAT_LSB = 1;
localparam integer MSTAT_UNVERIFIED_BIT = MSTAT_RSTAT_LSB + RSTAT_W;
localparam integer MSTAT_W = MSTAT_UNVERIFIED_BIT + 1;
localparam integer SW_STATE_LSB = 0;
localparam integer SW_VERDICT_LSB = SW_STATE_LSB + STATE_W;
localparam integer SW_ERR_CODE_LSB = SW_VERDICT_LSB + VERDICT_W;
localparam integer SW_ACCESS_LSB = SW_ERR_CODE_LSB + ERR_W;
localparam integer SW_SOURCE_BIT = SW_ACCESS_LSB + ACC_W;
localparam integer SW_RUN_CNT_LSB = SW_SOURCE_BIT + 1;
localparam integer SW_FUSE_ERR_BIT = SW_RUN_CNT_LSB + RUN_CNT_W;
localparam integer SW_PASS_BIT = SW_FUSE_ERR_BIT + 1;  // pass of the run now or last in op issue
localparam integer SW_MEM_LSB = SW_PASS_BIT + 1;
localparam integer SW_FAILS_LSB = SW_MEM_LSB + NUM_MEMS * MSTAT_W;
localparam integer SW_LOG_LEVEL_LSB = SW_FAILS_LSB + FAIL_CNT_W;
localparam integer SW_LOG_OVF_BIT = SW_LOG_LEVEL_LSB + LOG_CNT_W;
localparam integer SW_STAT_W = SW_LOG_OVF_BIT + 1;  // the part STATUS captures
localparam integer SW_DIAG_IDX_LSB = SW_STAT_W;
localparam integer SW_DIAG_DATA_LSB = SW_DIAG_IDX_LSB + DIAG_IDX_W;
localparam integer SW_REP_IDX_LSB = SW_DIAG_DATA_LSB + DITEM_W;
localparam integer SW_REP_REG_LSB = SW_REP_IDX_LSB + MEM_IDX_W;
localparam integer SW_REP_UNVERIFIED_BIT = SW_REP_REG_LSB + RWORD_W;
localparam integer STATUS_WORD_W = SW_REP_UNVERIFIED_BIT + 1;

// ---------------------------------------------------------------- STATUS DR (capture): result, status fields, progress
localparam integer STAT_FIELDS_LSB = RESULT_W;
localparam integer STAT_PROGRESS_LSB = STAT_FIELDS_LSB + SW_STAT_W;
localparam integer STAT_LEN = STAT_PROGRESS_LSB + PROGRESS_W;

// ---------------------------------------------------------------- crossing bundle
localparam integer PAYLOAD_W = DIAG_UPD_LEN;  // the longest written register (checked in alb_mbist)

// ---------------------------------------------------------------- timing
localparam integer CONTROL_LATENCY_MAX = 8;  // clk cycles, Update-DR to the controller's strobe
localparam integer ABORT_CYCLES_MAX = 8;  // clk cycles, STOP strobe to IDLE with every SRAM released
localparam integer PIPE_BASE = 4;  // op issue to registered fail: PIPE_BASE + READ_LAT cycles
localparam integer DRAIN_CYCLES_MAX = 64;  // run overhead of start and drain, per pass

/* verilator lint_on UNUSEDPARAM */
