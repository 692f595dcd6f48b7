// Prints "NAME VALUE" for the register-map names of sw/lbist/alb_lbist_regs.h, taken from the
// localparams of rtl/lbist/alb_lbist_defs.vh under this module's configuration parameters
// (iverilog -P).
module regs_dump;
  parameter integer NUM_CHAINS = 32;
  parameter integer MAX_CHAIN_LEN = 1024;
  parameter integer PRPG_W = 64;
  parameter integer MISR_W = 64;
  parameter integer NUM_DOMAINS = 4;
  parameter integer MASK_ENTRIES = 32;
  parameter integer CKPT_DEPTH = 16;
  parameter integer PATTERN_W = 16;
  parameter [31:0] IDCODE = 32'h0;  // from the configuration's top-level binding

`include "alb_lbist_defs.vh"

  // Bit 0 of a register or item that the include places implicitly
  localparam integer LSB_IMPLICIT = 0;

  initial begin
    $display("IR_LEN %0d", IR_W);
    $display("IR_IDCODE %0d", IR_IDCODE);
    $display("IR_CONFIG %0d", IR_CONFIG);
    $display("IR_MASK %0d", IR_MASK);
    $display("IR_EXPECT %0d", IR_EXPECT);
    $display("IR_CONTROL %0d", IR_CONTROL);
    $display("IR_STATUS %0d", IR_STATUS);
    $display("IR_DIAG %0d", IR_DIAG);
    $display("IR_CHAINLEN %0d", IR_CHAINLEN);
    $display("IR_BYPASS %0d", IR_BYPASS);
    $display("IR_CAPTURE %0d", IR_CAPTURE);
    $display("IDCODE %0d", IDCODE);
    $display("IDCODE_LEN %0d", IDCODE_LEN);
    $display("BYPASS_LEN %0d", 1);  // 1149.1 bypass register
    $display("RESULT_LSB %0d", LSB_IMPLICIT);
    $display("RESULT_W %0d", RESULT_W);
    $display("RES_OK %0d", RES_OK);
    $display("RES_DROPPED_BUSY %0d", RES_DROPPED_BUSY);
    $display("RES_DROPPED_SHORT %0d", RES_DROPPED_SHORT);
    $display("ST_IDLE %0d", ST_IDLE);
    $display("ST_CHECK %0d", ST_CHECK);
    $display("ST_FLUSH_PRE %0d", ST_FLUSH_PRE);
    $display("ST_LOAD %0d", ST_LOAD);
    $display("ST_CAPTURE %0d", ST_CAPTURE);
    $display("ST_SHIFT %0d", ST_SHIFT);
    $display("ST_FLUSH_POST %0d", ST_FLUSH_POST);
    $display("ST_COMPARE %0d", ST_COMPARE);
    $display("ST_DONE %0d", ST_DONE);
    $display("ST_ABORT %0d", ST_ABORT);
    $display("VERDICT_NONE %0d", VERDICT_NONE);
    $display("VERDICT_PASS %0d", VERDICT_PASS);
    $display("VERDICT_FAIL %0d", VERDICT_FAIL);
    $display("VERDICT_ERROR %0d", VERDICT_ERROR);
    $display("ERR_NONE %0d", ERR_NONE);
    $display("ERR_ZERO_PATTERNS %0d", ERR_ZERO_PATTERNS);
    $display("ERR_BAD_CHAIN_LEN %0d", ERR_BAD_CHAIN_LEN);
    $display("ERR_ZERO_SEED %0d", ERR_ZERO_SEED);
    $display("ERR_BAD_POLY %0d", ERR_BAD_POLY);
    $display("ERR_BAD_CKPT %0d", ERR_BAD_CKPT);
    $display("ERR_ACCESS %0d", ERR_ACCESS);
    $display("ERR_STUCK0 %0d", ERR_STUCK0);
    $display("ERR_STUCK1 %0d", ERR_STUCK1);
    $display("ERR_INVERTED %0d", ERR_INVERTED);
    $display("ERR_LONG %0d", ERR_LONG);
    $display("ERR_BAD_SEQUENCE %0d", ERR_BAD_SEQUENCE);
    $display("ERR_SHORT %0d", ERR_SHORT);
    $display("ERR_ABORTED %0d", ERR_ABORTED);
    $display("ERR_PHASE_PRE %0d", ERR_PHASE_PRE);
    $display("ERR_PHASE_POST %0d", ERR_PHASE_POST);
    $display("ACC_LOST_WRITE_BIT %0d", ACC_LOST_WRITE);
    $display("ACC_WRITE_BUSY_BIT %0d", ACC_WRITE_BUSY);
    $display("ACC_MASK_FULL_BIT %0d", ACC_MASK_FULL);
    $display("ACC_TAP_RESET_BIT %0d", ACC_TAP_RESET);
    $display("ACC_LOST_WRITE %0d", 1 << ACC_LOST_WRITE);
    $display("ACC_WRITE_BUSY %0d", 1 << ACC_WRITE_BUSY);
    $display("ACC_MASK_FULL %0d", 1 << ACC_MASK_FULL);
    $display("ACC_TAP_RESET %0d", 1 << ACC_TAP_RESET);
    $display("MASK_OP_NOP %0d", MASK_OP_NOP);
    $display("MASK_OP_ADD %0d", MASK_OP_ADD);
    $display("MASK_OP_CLEAR %0d", MASK_OP_CLEAR);
    $display("CTL_RUN_BIT %0d", CTL_RUN_BIT);
    $display("CTL_STOP_BIT %0d", CTL_STOP_BIT);
    $display("CTL_CLEAR_BIT %0d", CTL_CLEAR_BIT);
    $display("CTL_LEN %0d", CTL_LEN);
    $display("DIAG_IDX_W %0d", DIAG_IDX_W);
    $display("DIAG_CLASS_LSB %0d", DIAG_NUM_W);  // class sits above the number
    $display("DIAG_CLASS_W %0d", DIAG_CLASS_W);
    $display("DIAG_NUM_LSB %0d", LSB_IMPLICIT);
    $display("DIAG_NUM_W %0d", DIAG_NUM_W);
    $display("DIAG_CLASS_CHAIN %0d", DIAG_CLASS_CHAIN);
    $display("DIAG_CLASS_CKPT %0d", DIAG_CLASS_CKPT);
    $display("DIAG_CLASS_FINAL %0d", DIAG_CLASS_FINAL);

    $display("NUM_CHAINS %0d", NUM_CHAINS);
    $display("MAX_CHAIN_LEN %0d", MAX_CHAIN_LEN);
    $display("PRPG_W %0d", PRPG_W);
    $display("MISR_W %0d", MISR_W);
    $display("NUM_DOMAINS %0d", NUM_DOMAINS);
    $display("MASK_ENTRIES %0d", MASK_ENTRIES);
    $display("CKPT_DEPTH %0d", CKPT_DEPTH);
    $display("PATTERN_W %0d", PATTERN_W);
    $display("MISR_POLY %0d", MISR_POLY);
    $display("FLUSH_SHIFTS %0d", FLUSH_SHIFTS);

    // widths as the distance to the next field, so a gap or overlap shows
    $display("CONFIG_LEN %0d", CFG_LEN);
    $display("CONFIG_PATTERNS_LSB %0d", CFG_PATTERNS_LSB);
    $display("CONFIG_PATTERNS_W %0d", CFG_SEED_LSB - CFG_PATTERNS_LSB);
    $display("CONFIG_SEED_LSB %0d", CFG_SEED_LSB);
    $display("CONFIG_SEED_W %0d", CFG_POLY_LSB - CFG_SEED_LSB);
    $display("CONFIG_POLY_LSB %0d", CFG_POLY_LSB);
    $display("CONFIG_POLY_W %0d", CFG_CHAIN_LEN_LSB - CFG_POLY_LSB);
    $display("CONFIG_CHAIN_LEN_LSB %0d", CFG_CHAIN_LEN_LSB);
    $display("CONFIG_CHAIN_LEN_W %0d", CFG_DIV_LSB - CFG_CHAIN_LEN_LSB);
    $display("CONFIG_SHIFT_DIV_LSB %0d", CFG_DIV_LSB);
    $display("CONFIG_SHIFT_DIV_W %0d", CFG_KLOG_LSB - CFG_DIV_LSB);
    $display("CONFIG_CKPT_LOG2_LSB %0d", CFG_KLOG_LSB);
    $display("CONFIG_CKPT_LOG2_W %0d", CFG_SETTLE_LSB - CFG_KLOG_LSB);
    $display("CONFIG_SETTLE_LSB %0d", CFG_SETTLE_LSB);
    $display("CONFIG_SETTLE_W %0d", CFG_LEN - CFG_SETTLE_LSB);

    $display("MASK_LEN %0d", MASK_LEN);
    $display("MASK_OP_LSB %0d", MASK_OP_LSB);
    $display("MASK_OP_W %0d", MASK_CHAIN_LSB - MASK_OP_LSB);
    $display("MASK_CHAIN_LSB %0d", MASK_CHAIN_LSB);
    $display("MASK_CHAIN_W %0d", MASK_FIRST_LSB - MASK_CHAIN_LSB);
    $display("MASK_FIRST_LSB %0d", MASK_FIRST_LSB);
    $display("MASK_FIRST_W %0d", MASK_LAST_LSB - MASK_FIRST_LSB);
    $display("MASK_LAST_LSB %0d", MASK_LAST_LSB);
    $display("MASK_LAST_W %0d", MASK_LEN - MASK_LAST_LSB);

    $display("EXPECT_LEN %0d", EXP_LEN);
    $display("EXPECT_FINAL_BIT %0d", EXP_FINAL_BIT);
    $display("EXPECT_INDEX_LSB %0d", EXP_INDEX_LSB);
    $display("EXPECT_INDEX_W %0d", EXP_SIG_LSB - EXP_INDEX_LSB);
    $display("EXPECT_SIG_LSB %0d", EXP_SIG_LSB);
    $display("EXPECT_SIG_W %0d", EXP_LEN - EXP_SIG_LSB);
    $display("CONTROL_LEN %0d", CTL_LEN);
    $display("CHAINLEN_LEN %0d", CLEN_LEN);
    $display("CHAINLEN_CHAIN_LSB %0d", CLEN_CHAIN_LSB);
    $display("CHAINLEN_CHAIN_W %0d", CLEN_LEN_LSB - CLEN_CHAIN_LSB);
    $display("CHAINLEN_LENGTH_LSB %0d", CLEN_LEN_LSB);
    $display("CHAINLEN_LENGTH_W %0d", CLEN_LEN - CLEN_LEN_LSB);

    $display("STATUS_LEN %0d", STAT_LEN);
    $display("STATUS_RESULT_LSB %0d", LSB_IMPLICIT);
    $display("STATUS_RESULT_W %0d", STAT_FIELDS_LSB);
    $display("STATUS_STATE_LSB %0d", STAT_FIELDS_LSB + SW_STATE_LSB);
    $display("STATUS_STATE_W %0d", SW_VERDICT_LSB - SW_STATE_LSB);
    $display("STATUS_VERDICT_LSB %0d", STAT_FIELDS_LSB + SW_VERDICT_LSB);
    $display("STATUS_VERDICT_W %0d", SW_ERR_CODE_LSB - SW_VERDICT_LSB);
    $display("STATUS_ERR_CODE_LSB %0d", STAT_FIELDS_LSB + SW_ERR_CODE_LSB);
    $display("STATUS_ERR_CODE_W %0d", SW_ERR_CHAIN_LSB - SW_ERR_CODE_LSB);
    $display("STATUS_ERR_CHAIN_LSB %0d", STAT_FIELDS_LSB + SW_ERR_CHAIN_LSB);
    $display("STATUS_ERR_CHAIN_W %0d", SW_ERR_PHASE_BIT - SW_ERR_CHAIN_LSB);
    $display("STATUS_ERR_PHASE_BIT %0d", STAT_FIELDS_LSB + SW_ERR_PHASE_BIT);
    $display("STATUS_FAIL_FINAL_BIT %0d", STAT_FIELDS_LSB + SW_FAIL_FINAL_BIT);
    $display("STATUS_FAIL_CKPT_LSB %0d", STAT_FIELDS_LSB + SW_FAIL_CKPT_LSB);
    $display("STATUS_FAIL_CKPT_W %0d", SW_WIN_FIRST_LSB - SW_FAIL_CKPT_LSB);
    $display("STATUS_WIN_FIRST_LSB %0d", STAT_FIELDS_LSB + SW_WIN_FIRST_LSB);
    $display("STATUS_WIN_FIRST_W %0d", SW_WIN_LAST_LSB - SW_WIN_FIRST_LSB);
    $display("STATUS_WIN_LAST_LSB %0d", STAT_FIELDS_LSB + SW_WIN_LAST_LSB);
    $display("STATUS_WIN_LAST_W %0d", SW_ACCESS_LSB - SW_WIN_LAST_LSB);
    $display("STATUS_ACCESS_LSB %0d", STAT_FIELDS_LSB + SW_ACCESS_LSB);
    $display("STATUS_ACCESS_W %0d", SW_STAT_W - SW_ACCESS_LSB);
    $display("STATUS_PROGRESS_LSB %0d", STAT_PROGRESS_LSB);
    $display("STATUS_PROGRESS_W %0d", STAT_LEN - STAT_PROGRESS_LSB);

    $display("DIAG_LEN %0d", DIAG_LEN);
    $display("DIAG_INDEX_LSB %0d", DIAG_INDEX_LSB);
    $display("DIAG_INDEX_W %0d", DIAG_IDX_W);
    $display("DIAG_RESULT_LSB %0d", LSB_IMPLICIT);
    $display("DIAG_RESULT_W %0d", DIAG_ECHO_LSB);
    $display("DIAG_ECHO_LSB %0d", DIAG_ECHO_LSB);
    $display("DIAG_ECHO_W %0d", DIAG_DATA_LSB - DIAG_ECHO_LSB);
    $display("DIAG_DATA_LSB %0d", DIAG_DATA_LSB);
    $display("DIAG_DATA_W %0d", DIAG_LEN - DIAG_DATA_LSB);
    $display("DITEM_LEN_LSB %0d", DITEM_LEN_LSB);
    $display("DITEM_LEN_W %0d", DITEM_CODE_LSB - DITEM_LEN_LSB);
    $display("DITEM_CODE_LSB %0d", DITEM_CODE_LSB);
    $display("DITEM_CODE_W %0d", ERR_W);
    $display("DITEM_SIG_LSB %0d", LSB_IMPLICIT);
    $display("DITEM_SIG_W %0d", DITEM_VALID_BIT);
    $display("DITEM_VALID_BIT %0d", DITEM_VALID_BIT);
    $finish(0);
  end
endmodule
