// Prints "NAME VALUE" for the names of sw/mbist/alb_mbist_regs.h, taken from the localparams of
// rtl/mbist/alb_mbist_defs.vh under the configuration parameters of a top's binding (iverilog -P).
module regs_dump;
  parameter integer NUM_MEMS = 4;
  parameter integer ADDR_W = 12;
  parameter integer DATA_W = 32;
  parameter integer ROW_W = 9;
  parameter integer SPARE_ROWS_MAX = 2;
  parameter integer SPARE_IOS_MAX = 1;
  parameter integer USER_ELEMENTS = 16;
  parameter integer FAIL_LOG_DEPTH = 16;
  parameter [31:0] IDCODE = 32'h0;
  parameter [8*NUM_MEMS-1:0] MEM_ADDR_W = 0;
  parameter [8*NUM_MEMS-1:0] MEM_DATA_W = 0;
  parameter [8*NUM_MEMS-1:0] MEM_MUX_LOG2 = 0;
  parameter [8*NUM_MEMS-1:0] MEM_SPARE_ROWS = 0;
  parameter [8*NUM_MEMS-1:0] MEM_SPARE_IOS = 0;
  parameter [8*NUM_MEMS-1:0] MEM_READ_LAT = 0;

  `include "alb_tap_defs.vh"
  `include "alb_mbist_defs.vh"

  // Bits that the include places implicitly: bit 0 of a register or item, and the slot layout
  // {en, value} of a repair word slot (RW_ROW_SLOT_W = 1 + ROW_W).
  localparam integer LSB_IMPLICIT = 0;
  localparam integer SLOT_VALUE_IMPLICIT = 1;
  localparam integer DIAG_DR_LEN = (DIAG_LEN > DIAG_UPD_LEN) ? DIAG_LEN : DIAG_UPD_LEN;
  localparam integer REPAIR_DR_LEN = (REP_LEN > REP_UPD_LEN) ? REP_LEN : REP_UPD_LEN;

  integer n;

  initial begin
    // ---------------------------------------------------------------- common
    $display("IR_LEN %0d", IR_W);
    $display("IR_IDCODE %0d", IR_IDCODE);
    $display("IR_CONFIG %0d", IR_CONFIG);
    $display("IR_ALGO %0d", IR_ALGO);
    $display("IR_CONTROL %0d", IR_CONTROL);
    $display("IR_STATUS %0d", IR_STATUS);
    $display("IR_DIAG %0d", IR_DIAG);
    $display("IR_REPAIR %0d", IR_REPAIR);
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
    $display("MAX_OPS %0d", MAX_OPS);
    $display("FIFO_DEPTH %0d", FIFO_DEPTH);
    $display("PAUSE_MAX %0d", PAUSE_MAX);
    $display("ST_IDLE %0d", ST_IDLE);
    $display("ST_CHECK %0d", ST_CHECK);
    $display("ST_TEST %0d", ST_TEST);
    $display("ST_DRAIN %0d", ST_DRAIN);
    $display("ST_APPLY %0d", ST_APPLY);
    $display("ST_VERIFY %0d", ST_VERIFY);
    $display("ST_DONE %0d", ST_DONE);
    $display("ST_ABORT %0d", ST_ABORT);
    $display("VERDICT_NONE %0d", VERDICT_NONE);
    $display("VERDICT_PASS %0d", VERDICT_PASS);
    $display("VERDICT_FAIL %0d", VERDICT_FAIL);
    $display("VERDICT_REPAIRED %0d", VERDICT_REPAIRED);
    $display("VERDICT_ERROR %0d", VERDICT_ERROR);
    $display("ERR_NONE %0d", ERR_NONE);
    $display("ERR_NO_MEMS %0d", ERR_NO_MEMS);
    $display("ERR_EMPTY_USER %0d", ERR_EMPTY_USER);
    $display("ERR_BAD_BG %0d", ERR_BAD_BG);
    $display("ERR_BAD_ALGO %0d", ERR_BAD_ALGO);
    $display("ERR_BAD_PAUSE %0d", ERR_BAD_PAUSE);
    $display("ERR_BAD_MODE %0d", ERR_BAD_MODE);
    $display("ERR_ACCESS %0d", ERR_ACCESS);
    $display("ERR_ABORTED %0d", ERR_ABORTED);
    $display("ACC_LOST_WRITE_BIT %0d", ACC_LOST_WRITE);
    $display("ACC_WRITE_BUSY_BIT %0d", ACC_WRITE_BUSY);
    $display("ACC_TAP_RESET_BIT %0d", ACC_TAP_RESET);
    $display("ACC_RUN_IGNORED_BIT %0d", ACC_RUN_IGNORED);
    $display("ACC_BAD_CONTROL_BIT %0d", ACC_BAD_CONTROL);
    $display("ACC_BAD_APPLY_BIT %0d", ACC_BAD_APPLY);
    $display("ACC_BAD_REPAIR_BIT %0d", ACC_BAD_REPAIR);
    $display("ACC_LOST_WRITE %0d", 1 << ACC_LOST_WRITE);
    $display("ACC_WRITE_BUSY %0d", 1 << ACC_WRITE_BUSY);
    $display("ACC_TAP_RESET %0d", 1 << ACC_TAP_RESET);
    $display("ACC_RUN_IGNORED %0d", 1 << ACC_RUN_IGNORED);
    $display("ACC_BAD_CONTROL %0d", 1 << ACC_BAD_CONTROL);
    $display("ACC_BAD_APPLY %0d", 1 << ACC_BAD_APPLY);
    $display("ACC_BAD_REPAIR %0d", 1 << ACC_BAD_REPAIR);
    $display("RS_NONE %0d", RS_NONE);
    $display("RS_CLEAN %0d", RS_CLEAN);
    $display("RS_REPAIRABLE %0d", RS_REPAIRABLE);
    $display("RS_REPAIRED %0d", RS_REPAIRED);
    $display("RS_UNREPAIRABLE %0d", RS_UNREPAIRABLE);
    $display("RS_VERIFY_FAIL %0d", RS_VERIFY_FAIL);
    $display("RS_NO_SPARES %0d", RS_NO_SPARES);
    $display("MSTAT_FAILED_BIT %0d", MSTAT_FAILED_BIT);
    $display("MSTAT_RSTAT_LSB %0d", MSTAT_RSTAT_LSB);
    $display("MSTAT_RSTAT_W %0d", MSTAT_UNVERIFIED_BIT - MSTAT_RSTAT_LSB);
    $display("MSTAT_UNVERIFIED_BIT %0d", MSTAT_UNVERIFIED_BIT);
    $display("MSTAT_W %0d", MSTAT_W);
    $display("ALGO_MATS_PLUS %0d", ALGO_MATS_PLUS);
    $display("ALGO_MARCH_C_MINUS %0d", ALGO_MARCH_C_MINUS);
    $display("ALGO_MARCH_SS %0d", ALGO_MARCH_SS);
    $display("ALGO_MARCH_LR %0d", ALGO_MARCH_LR);
    $display("ALGO_RETENTION %0d", ALGO_RETENTION);
    $display("ALGO_USER %0d", ALGO_USER);
    $display("BG_CHECKER %0d", BG_CHECKER);
    $display("MODE_TEST %0d", MODE_TEST);
    $display("MODE_ANALYZE %0d", MODE_ANALYZE);
    $display("MODE_REPAIR %0d", MODE_REPAIR);
    $display("MODE_VERIFY %0d", MODE_VERIFY);
    $display("LOG_FIRST %0d", LOG_FIRST);
    $display("LOG_ALL %0d", LOG_ALL);
    $display("PASS_TEST %0d", PASS_TEST);
    $display("PASS_VERIFY %0d", PASS_VERIFY);
    $display("SOURCE_TAP %0d", SOURCE_TAP);
    $display("SOURCE_POWER_UP %0d", SOURCE_POWER_UP);
    $display("ELEM_W %0d", ELEM_W);
    $display("ELEM_PAUSE_BIT %0d", ELEM_PAUSE_BIT);
    $display("ELEM_DOWN_BIT %0d", ELEM_DOWN_BIT);
    $display("ELEM_NOPS_LSB %0d", ELEM_NOPS_LSB);
    $display("ELEM_NOPS_W %0d", ELEM_OPS_LSB - ELEM_NOPS_LSB);
    $display("ELEM_OPS_LSB %0d", ELEM_OPS_LSB);
    $display("ELEM_OPS_W %0d", ELEM_W - ELEM_OPS_LSB);
    $display("ELEM_OP_W %0d", (ELEM_W - ELEM_OPS_LSB) / MAX_OPS);
    $display("ELEM_P_LSB %0d", ELEM_P_LSB);
    $display("ELEM_P_W %0d", PAUSE_W);
    $display("OPF_WRITE_BIT %0d", OPF_WRITE_BIT);
    $display("OPF_DATA_BIT %0d", OPF_DATA_BIT);
    $display("ALGO_OP_NOP %0d", ALGO_OP_NOP);
    $display("ALGO_OP_WRITE %0d", ALGO_OP_WRITE);
    $display("ALGO_OP_CLEAR %0d", ALGO_OP_CLEAR);
    $display("CTL_RUN_BIT %0d", CTL_RUN_BIT);
    $display("CTL_STOP_BIT %0d", CTL_STOP_BIT);
    $display("CTL_CLEAR_BIT %0d", CTL_CLEAR_BIT);
    $display("CTL_APPLY_BIT %0d", CTL_APPLY_BIT);
    $display("CTL_LEN %0d", CTL_LEN);
    $display("DIAG_IDX_W %0d", DIAG_IDX_W);
    $display("DIAG_CLASS_LSB %0d", DIAG_NUM_W);  // the class sits above the number
    $display("DIAG_CLASS_W %0d", DIAG_CLASS_W);
    $display("DIAG_NUM_LSB %0d", LSB_IMPLICIT);
    $display("DIAG_NUM_W %0d", DIAG_NUM_W);
    $display("DIAG_CLASS_LOG %0d", DIAG_CLASS_LOG);
    $display("DIAG_CLASS_COUNT %0d", DIAG_CLASS_COUNT);
    $display("DIAG_CLASS_FIRST %0d", DIAG_CLASS_FIRST);
    $display("DIAG_CLASS_SOLUTION %0d", DIAG_CLASS_SOLUTION);
    $display("RW_SLOT_EN_BIT %0d", LSB_IMPLICIT);
    $display("RW_SLOT_VALUE_LSB %0d", SLOT_VALUE_IMPLICIT);

    // ---------------------------------------------------------------- configuration
    $display("NUM_MEMS %0d", NUM_MEMS);
    $display("ADDR_W %0d", ADDR_W);
    $display("DATA_W %0d", DATA_W);
    $display("ROW_W %0d", ROW_W);
    $display("IO_W %0d", IO_W);
    $display("MEM_IDX_W %0d", MEM_IDX_W);
    $display("SPARE_ROWS_MAX %0d", SPARE_ROWS_MAX);
    $display("SPARE_IOS_MAX %0d", SPARE_IOS_MAX);
    $display("USER_ELEMENTS %0d", USER_ELEMENTS);
    $display("USER_IDX_W %0d", USER_IDX_W);
    $display("FAIL_LOG_DEPTH %0d", FAIL_LOG_DEPTH);
    $display("LOG_CNT_W %0d", LOG_CNT_W);
    $display("BG_IDX_MAX %0d", BG_IDX_MAX);
    for (n = 0; n < NUM_MEMS; n = n + 1) begin
      $display("SRAM%0d_ADDR_W %0d", n, MEM_ADDR_W[8*n+:8]);
      $display("SRAM%0d_DATA_W %0d", n, MEM_DATA_W[8*n+:8]);
      $display("SRAM%0d_MUX_LOG2 %0d", n, MEM_MUX_LOG2[8*n+:8]);
      $display("SRAM%0d_SPARE_ROWS %0d", n, MEM_SPARE_ROWS[8*n+:8]);
      $display("SRAM%0d_SPARE_IOS %0d", n, MEM_SPARE_IOS[8*n+:8]);
      $display("SRAM%0d_READ_LAT %0d", n, MEM_READ_LAT[8*n+:8]);
    end

    // widths as the distance to the next field, so a gap or an overlap shows
    $display("CONFIG_LEN %0d", CFG_LEN);
    $display("CONFIG_ALGO_LSB %0d", CFG_ALGO_LSB);
    $display("CONFIG_ALGO_W %0d", CFG_MEM_EN_LSB - CFG_ALGO_LSB);
    $display("CONFIG_MEM_EN_LSB %0d", CFG_MEM_EN_LSB);
    $display("CONFIG_MEM_EN_W %0d", CFG_BG_LSB - CFG_MEM_EN_LSB);
    $display("CONFIG_BG_LSB %0d", CFG_BG_LSB);
    $display("CONFIG_BG_W %0d", CFG_BG_SET_BIT - CFG_BG_LSB);
    $display("CONFIG_BG_SET_BIT %0d", CFG_BG_SET_BIT);
    $display("CONFIG_ROW_FAST_BIT %0d", CFG_ROW_FAST_BIT);
    $display("CONFIG_PAUSE_LSB %0d", CFG_PAUSE_LSB);
    $display("CONFIG_PAUSE_W %0d", CFG_MODE_LSB - CFG_PAUSE_LSB);
    $display("CONFIG_MODE_LSB %0d", CFG_MODE_LSB);
    $display("CONFIG_MODE_W %0d", CFG_LOG_ALL_BIT - CFG_MODE_LSB);
    $display("CONFIG_LOG_ALL_BIT %0d", CFG_LOG_ALL_BIT);

    $display("ALGO_LEN %0d", ALG_LEN);
    $display("ALGO_OP_LSB %0d", ALG_OP_LSB);
    $display("ALGO_OP_W %0d", ALG_INDEX_LSB - ALG_OP_LSB);
    $display("ALGO_INDEX_LSB %0d", ALG_INDEX_LSB);
    $display("ALGO_INDEX_W %0d", ALG_LAST_BIT - ALG_INDEX_LSB);
    $display("ALGO_LAST_BIT %0d", ALG_LAST_BIT);
    $display("ALGO_ELEM_LSB %0d", ALG_ELEM_LSB);
    $display("ALGO_ELEM_W %0d", ALG_LEN - ALG_ELEM_LSB);

    $display("STATUS_LEN %0d", STAT_LEN);
    $display("STATUS_RESULT_LSB %0d", LSB_IMPLICIT);
    $display("STATUS_RESULT_W %0d", STAT_FIELDS_LSB);
    $display("STATUS_STATE_LSB %0d", STAT_FIELDS_LSB + SW_STATE_LSB);
    $display("STATUS_STATE_W %0d", SW_VERDICT_LSB - SW_STATE_LSB);
    $display("STATUS_VERDICT_LSB %0d", STAT_FIELDS_LSB + SW_VERDICT_LSB);
    $display("STATUS_VERDICT_W %0d", SW_ERR_CODE_LSB - SW_VERDICT_LSB);
    $display("STATUS_ERR_CODE_LSB %0d", STAT_FIELDS_LSB + SW_ERR_CODE_LSB);
    $display("STATUS_ERR_CODE_W %0d", SW_ACCESS_LSB - SW_ERR_CODE_LSB);
    $display("STATUS_ACCESS_LSB %0d", STAT_FIELDS_LSB + SW_ACCESS_LSB);
    $display("STATUS_ACCESS_W %0d", SW_SOURCE_BIT - SW_ACCESS_LSB);
    $display("STATUS_SOURCE_BIT %0d", STAT_FIELDS_LSB + SW_SOURCE_BIT);
    $display("STATUS_RUN_COUNT_LSB %0d", STAT_FIELDS_LSB + SW_RUN_CNT_LSB);
    $display("STATUS_RUN_COUNT_W %0d", SW_FUSE_ERR_BIT - SW_RUN_CNT_LSB);
    $display("STATUS_FUSE_ERR_BIT %0d", STAT_FIELDS_LSB + SW_FUSE_ERR_BIT);
    $display("STATUS_PASS_BIT %0d", STAT_FIELDS_LSB + SW_PASS_BIT);
    $display("STATUS_MEM_LSB %0d", STAT_FIELDS_LSB + SW_MEM_LSB);
    $display("STATUS_MEM_W %0d", SW_FAILS_LSB - SW_MEM_LSB);
    $display("STATUS_FAILS_LSB %0d", STAT_FIELDS_LSB + SW_FAILS_LSB);
    $display("STATUS_FAILS_W %0d", SW_LOG_LEVEL_LSB - SW_FAILS_LSB);
    $display("STATUS_LOG_LEVEL_LSB %0d", STAT_FIELDS_LSB + SW_LOG_LEVEL_LSB);
    $display("STATUS_LOG_LEVEL_W %0d", SW_LOG_OVF_BIT - SW_LOG_LEVEL_LSB);
    $display("STATUS_LOG_OVF_BIT %0d", STAT_FIELDS_LSB + SW_LOG_OVF_BIT);
    $display("STATUS_PROGRESS_LSB %0d", STAT_PROGRESS_LSB);
    $display("STATUS_PROGRESS_W %0d", STAT_LEN - STAT_PROGRESS_LSB);

    $display("DIAG_LEN %0d", DIAG_DR_LEN);
    $display("DIAG_UPD_LEN %0d", DIAG_UPD_LEN);
    $display("DIAG_INDEX_LSB %0d", DIAG_INDEX_LSB);
    $display("DIAG_INDEX_W %0d", DIAG_POP_BIT - DIAG_INDEX_LSB);
    $display("DIAG_POP_BIT %0d", DIAG_POP_BIT);
    $display("DIAG_POP_RUN_LSB %0d", DIAG_POP_RUN_LSB);
    $display("DIAG_POP_RUN_W %0d", DIAG_POP_SEQ_LSB - DIAG_POP_RUN_LSB);
    $display("DIAG_POP_SEQ_LSB %0d", DIAG_POP_SEQ_LSB);
    $display("DIAG_POP_SEQ_W %0d", DIAG_UPD_LEN - DIAG_POP_SEQ_LSB);
    $display("DIAG_RESULT_LSB %0d", LSB_IMPLICIT);
    $display("DIAG_RESULT_W %0d", DIAG_ECHO_LSB);
    $display("DIAG_ECHO_LSB %0d", DIAG_ECHO_LSB);
    $display("DIAG_ECHO_W %0d", DIAG_DATA_LSB - DIAG_ECHO_LSB);
    $display("DIAG_DATA_LSB %0d", DIAG_DATA_LSB);
    $display("DIAG_DATA_W %0d", DIAG_LEN - DIAG_DATA_LSB);

    $display("FREC_W %0d", FREC_W);
    $display("FREC_PASS_BIT %0d", FREC_PASS_BIT);
    $display("FREC_ADDR_LSB %0d", FREC_ADDR_LSB);
    $display("FREC_ADDR_W %0d", FREC_VEC_LSB - FREC_ADDR_LSB);
    $display("FREC_VEC_LSB %0d", FREC_VEC_LSB);
    $display("FREC_VEC_W %0d", FREC_ELEM_LSB - FREC_VEC_LSB);
    $display("FREC_ELEM_LSB %0d", FREC_ELEM_LSB);
    $display("FREC_ELEM_W %0d", FREC_OP_LSB - FREC_ELEM_LSB);
    $display("FREC_OP_LSB %0d", FREC_OP_LSB);
    $display("FREC_OP_W %0d", FREC_BG_LSB - FREC_OP_LSB);
    $display("FREC_BG_LSB %0d", FREC_BG_LSB);
    $display("FREC_BG_W %0d", FREC_W - FREC_BG_LSB);

    $display("LOG_W %0d", LOG_W);
    $display("LOG_MEM_LSB %0d", LOG_MEM_LSB);
    $display("LOG_MEM_W %0d", LOG_REC_LSB - LOG_MEM_LSB);
    $display("LOG_REC_LSB %0d", LOG_REC_LSB);
    $display("LOG_REC_W %0d", LOG_SEQ_LSB - LOG_REC_LSB);
    $display("LOG_SEQ_LSB %0d", LOG_SEQ_LSB);
    $display("LOG_SEQ_W %0d", LOG_W - LOG_SEQ_LSB);

    $display("DLOG_W %0d", DLOG_W);
    $display("DLOG_VALID_BIT %0d", DLOG_VALID_BIT);
    $display("DLOG_ENTRY_LSB %0d", DLOG_ENTRY_LSB);
    $display("DLOG_ENTRY_W %0d", DLOG_RUN_LSB - DLOG_ENTRY_LSB);
    $display("DLOG_RUN_LSB %0d", DLOG_RUN_LSB);
    $display("DLOG_RUN_W %0d", DLOG_W - DLOG_RUN_LSB);
    $display("DCNT_W %0d", DCNT_W);
    $display("DCNT_TEST_LSB %0d", DCNT_TEST_LSB);
    $display("DCNT_TEST_W %0d", DCNT_VERIFY_LSB - DCNT_TEST_LSB);
    $display("DCNT_VERIFY_LSB %0d", DCNT_VERIFY_LSB);
    $display("DCNT_VERIFY_W %0d", DCNT_W - DCNT_VERIFY_LSB);
    $display("DFIRST_W %0d", DFIRST_W);
    $display("DFIRST_VALID_BIT %0d", DFIRST_VALID_BIT);
    $display("DFIRST_REC_LSB %0d", DFIRST_REC_LSB);
    $display("DFIRST_REC_W %0d", DFIRST_W - DFIRST_REC_LSB);
    $display("DSOL_W %0d", DSOL_W);
    $display("DSOL_VALID_BIT %0d", DSOL_VALID_BIT);
    $display("DSOL_FOUND_BIT %0d", DSOL_FOUND_BIT);
    $display("DSOL_WORD_LSB %0d", DSOL_WORD_LSB);
    $display("DSOL_WORD_W %0d", DSOL_W - DSOL_WORD_LSB);

    $display("RWORD_W %0d", RWORD_W);
    $display("RW_APPLY_BIT %0d", RW_APPLY_BIT);
    $display("RW_ROWS_LSB %0d", RW_ROWS_LSB);
    $display("RW_ROW_SLOT_W %0d", RW_ROW_SLOT_W);
    $display("RW_IOS_LSB %0d", RW_IOS_LSB);
    $display("RW_IO_SLOT_W %0d", RW_IO_SLOT_W);

    $display("REPAIR_LEN %0d", REPAIR_DR_LEN);
    $display("REPAIR_UPD_LEN %0d", REP_UPD_LEN);
    $display("REPAIR_MEM_LSB %0d", REP_MEM_LSB);
    $display("REPAIR_MEM_W %0d", REP_WRITE_BIT - REP_MEM_LSB);
    $display("REPAIR_WRITE_BIT %0d", REP_WRITE_BIT);
    $display("REPAIR_WORD_LSB %0d", REP_WORD_LSB);
    $display("REPAIR_WORD_W %0d", REP_UPD_LEN - REP_WORD_LSB);
    $display("REPAIR_RESULT_LSB %0d", LSB_IMPLICIT);
    $display("REPAIR_RESULT_W %0d", REP_ECHO_LSB);
    $display("REPAIR_ECHO_LSB %0d", REP_ECHO_LSB);
    $display("REPAIR_ECHO_W %0d", REP_REG_LSB - REP_ECHO_LSB);
    $display("REPAIR_REG_LSB %0d", REP_REG_LSB);
    $display("REPAIR_REG_W %0d", REP_UNVERIFIED_BIT - REP_REG_LSB);
    $display("REPAIR_UNVERIFIED_BIT %0d", REP_UNVERIFIED_BIT);
    $finish(0);
  end
endmodule
