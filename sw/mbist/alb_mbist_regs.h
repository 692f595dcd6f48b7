/* Alphecca-MBIST register map for software: IR codes, codes and flags, the March element encoding
 * and the JTAG data register layouts of the mcu and pad configurations (bit 0 is shifted first,
 * LSB nearest TDO). Every name starts with ALB_MBIST_, so the LBIST's header can sit beside it. */
#ifndef ALB_MBIST_REGS_H
#define ALB_MBIST_REGS_H

/* ---------------------------------------------------------------- instruction register */
#define ALB_MBIST_IR_LEN 5
#define ALB_MBIST_IR_IDCODE 0x01u
#define ALB_MBIST_IR_CONFIG 0x08u
#define ALB_MBIST_IR_ALGO 0x09u
#define ALB_MBIST_IR_CONTROL 0x0Bu
#define ALB_MBIST_IR_STATUS 0x0Cu
#define ALB_MBIST_IR_DIAG 0x0Du
#define ALB_MBIST_IR_REPAIR 0x0Eu
#define ALB_MBIST_IR_BYPASS 0x1Fu  /* and every undefined code */
#define ALB_MBIST_IR_CAPTURE 0x01u /* loaded in Capture-IR */

#define ALB_MBIST_IDCODE 0x1A1B1001u /* part 0xA1B1 */
#define ALB_MBIST_IDCODE_LEN 32
#define ALB_MBIST_BYPASS_LEN 1

/* ---------------------------------------------------------------- result field, bits [1:0] of every private DR */
#define ALB_MBIST_RESULT_LSB 0
#define ALB_MBIST_RESULT_W 2
#define ALB_MBIST_RES_OK 0u
#define ALB_MBIST_RES_DROPPED_BUSY 1u
#define ALB_MBIST_RES_DROPPED_SHORT 2u

/* ---------------------------------------------------------------- fixed sizes */
#define ALB_MBIST_MAX_OPS 8    /* operations per March element */
#define ALB_MBIST_FIFO_DEPTH 8 /* fail records per collar */
#define ALB_MBIST_PAUSE_MAX 24 /* pause of 2^p cycles, p = 0..24 */

/* ---------------------------------------------------------------- run states (STATUS.state) */
#define ALB_MBIST_ST_IDLE 0u
#define ALB_MBIST_ST_CHECK 1u
#define ALB_MBIST_ST_TEST 2u /* op issue, test (or analysis) pass */
#define ALB_MBIST_ST_DRAIN 3u
#define ALB_MBIST_ST_APPLY 4u
#define ALB_MBIST_ST_VERIFY 5u /* op issue, verify pass */
#define ALB_MBIST_ST_DONE 6u
#define ALB_MBIST_ST_ABORT 7u

/* ---------------------------------------------------------------- verdict */
#define ALB_MBIST_VERDICT_NONE 0u
#define ALB_MBIST_VERDICT_PASS 1u
#define ALB_MBIST_VERDICT_FAIL 2u
#define ALB_MBIST_VERDICT_REPAIRED 3u
#define ALB_MBIST_VERDICT_ERROR 4u

/* ---------------------------------------------------------------- error codes (STATUS.err_code) */
#define ALB_MBIST_ERR_NONE 0u
#define ALB_MBIST_ERR_NO_MEMS 1u
#define ALB_MBIST_ERR_EMPTY_USER 2u
#define ALB_MBIST_ERR_BAD_BG 3u
#define ALB_MBIST_ERR_BAD_ALGO 4u
#define ALB_MBIST_ERR_BAD_PAUSE 5u
#define ALB_MBIST_ERR_BAD_MODE 6u
#define ALB_MBIST_ERR_ACCESS 7u
#define ALB_MBIST_ERR_ABORTED 8u

/* ---------------------------------------------------------------- access flags (STATUS.access), cleared by a CONFIG */
#define ALB_MBIST_ACC_LOST_WRITE_BIT 0
#define ALB_MBIST_ACC_WRITE_BUSY_BIT 1
#define ALB_MBIST_ACC_TAP_RESET_BIT 2
#define ALB_MBIST_ACC_RUN_IGNORED_BIT 3
#define ALB_MBIST_ACC_BAD_CONTROL_BIT 4
#define ALB_MBIST_ACC_BAD_APPLY_BIT 5
#define ALB_MBIST_ACC_BAD_REPAIR_BIT 6
#define ALB_MBIST_ACC_LOST_WRITE 0x01u
#define ALB_MBIST_ACC_WRITE_BUSY 0x02u
#define ALB_MBIST_ACC_TAP_RESET 0x04u
#define ALB_MBIST_ACC_RUN_IGNORED 0x08u
#define ALB_MBIST_ACC_BAD_CONTROL 0x10u
#define ALB_MBIST_ACC_BAD_APPLY 0x20u
#define ALB_MBIST_ACC_BAD_REPAIR 0x40u

/* ---------------------------------------------------------------- per-SRAM repair status */
#define ALB_MBIST_RS_NONE 0u /* not analysed or verified in this run */
#define ALB_MBIST_RS_CLEAN 1u
#define ALB_MBIST_RS_REPAIRABLE 2u
#define ALB_MBIST_RS_REPAIRED 3u
#define ALB_MBIST_RS_UNREPAIRABLE 4u
#define ALB_MBIST_RS_VERIFY_FAIL 5u
#define ALB_MBIST_RS_NO_SPARES 6u

/* One SRAM's slot of STATUS.mem; SRAM n at STATUS_MEM_LSB + n x MSTAT_W */
#define ALB_MBIST_MSTAT_FAILED_BIT 0
#define ALB_MBIST_MSTAT_RSTAT_LSB 1
#define ALB_MBIST_MSTAT_RSTAT_W 3
#define ALB_MBIST_MSTAT_UNVERIFIED_BIT 4
#define ALB_MBIST_MSTAT_W 5

/* ---------------------------------------------------------------- algorithms (CONFIG.algo); 6 and 7 are BAD_ALGO */
#define ALB_MBIST_ALGO_MATS_PLUS 0u
#define ALB_MBIST_ALGO_MARCH_C_MINUS 1u
#define ALB_MBIST_ALGO_MARCH_SS 2u
#define ALB_MBIST_ALGO_MARCH_LR 3u
#define ALB_MBIST_ALGO_RETENTION 4u
#define ALB_MBIST_ALGO_USER 5u

/* ---------------------------------------------------------------- backgrounds, modes, passes, run source */
#define ALB_MBIST_BG_CHECKER 7u /* codes 0..BG_IDX_MAX are b0 and b_k */
#define ALB_MBIST_MODE_TEST 0u
#define ALB_MBIST_MODE_ANALYZE 1u
#define ALB_MBIST_MODE_REPAIR 2u
#define ALB_MBIST_MODE_VERIFY 3u
#define ALB_MBIST_LOG_FIRST 0u
#define ALB_MBIST_LOG_ALL 1u
#define ALB_MBIST_PASS_TEST 0u
#define ALB_MBIST_PASS_VERIFY 1u
#define ALB_MBIST_SOURCE_TAP 0u
#define ALB_MBIST_SOURCE_POWER_UP 1u

/* ---------------------------------------------------------------- March element (ALGO.element) */
/* op j at ELEM_OPS_LSB + j x ELEM_OP_W; a pause element has p in ELEM_P_LSB, order and count 0 */
#define ALB_MBIST_ELEM_W 21
#define ALB_MBIST_ELEM_PAUSE_BIT 0
#define ALB_MBIST_ELEM_DOWN_BIT 1
#define ALB_MBIST_ELEM_NOPS_LSB 2 /* operations - 1 */
#define ALB_MBIST_ELEM_NOPS_W 3
#define ALB_MBIST_ELEM_OPS_LSB 5
#define ALB_MBIST_ELEM_OPS_W 16
#define ALB_MBIST_ELEM_OP_W 2
#define ALB_MBIST_ELEM_P_LSB 5
#define ALB_MBIST_ELEM_P_W 5
#define ALB_MBIST_OPF_WRITE_BIT 0 /* 1 write, 0 read */
#define ALB_MBIST_OPF_DATA_BIT 1  /* data d */

/* ---------------------------------------------------------------- ALGO ops */
#define ALB_MBIST_ALGO_OP_NOP 0u
#define ALB_MBIST_ALGO_OP_WRITE 1u /* element `index`; with `last`, n = index + 1 */
#define ALB_MBIST_ALGO_OP_CLEAR 2u /* n = 0 */

/* ---------------------------------------------------------------- CONTROL DR (both configurations): one command a write */
#define ALB_MBIST_CTL_RUN_BIT 0
#define ALB_MBIST_CTL_STOP_BIT 1
#define ALB_MBIST_CTL_CLEAR_BIT 2
#define ALB_MBIST_CTL_APPLY_BIT 3
#define ALB_MBIST_CTL_LEN 4

/* ---------------------------------------------------------------- DIAG item index: class in [7:5], number in [4:0] */
#define ALB_MBIST_DIAG_IDX_W 8
#define ALB_MBIST_DIAG_CLASS_LSB 5
#define ALB_MBIST_DIAG_CLASS_W 3
#define ALB_MBIST_DIAG_NUM_LSB 0
#define ALB_MBIST_DIAG_NUM_W 5
#define ALB_MBIST_DIAG_CLASS_LOG 0u      /* k-th record from the log head */
#define ALB_MBIST_DIAG_CLASS_COUNT 1u    /* SRAM n: fail counts per pass */
#define ALB_MBIST_DIAG_CLASS_FIRST 2u    /* 2n + pass: SRAM n's first fail of that pass */
#define ALB_MBIST_DIAG_CLASS_SOLUTION 3u /* SRAM n: repair solution */

/* ---------------------------------------------------------------- repair word slots: enable, then the row or IO */
#define ALB_MBIST_RW_SLOT_EN_BIT 0
#define ALB_MBIST_RW_SLOT_VALUE_LSB 1

/* ================================================================ mcu: four SRAMs */
#define ALB_MBIST_MCU_NUM_MEMS 4
#define ALB_MBIST_MCU_ADDR_W 12 /* maxima over the SRAMs */
#define ALB_MBIST_MCU_DATA_W 32
#define ALB_MBIST_MCU_ROW_W 9
#define ALB_MBIST_MCU_IO_W 5
#define ALB_MBIST_MCU_MEM_IDX_W 2
#define ALB_MBIST_MCU_SPARE_ROWS_MAX 2
#define ALB_MBIST_MCU_SPARE_IOS_MAX 1
#define ALB_MBIST_MCU_USER_ELEMENTS 16
#define ALB_MBIST_MCU_USER_IDX_W 4
#define ALB_MBIST_MCU_FAIL_LOG_DEPTH 16
#define ALB_MBIST_MCU_LOG_CNT_W 5
#define ALB_MBIST_MCU_BG_IDX_MAX 5

/* SRAM geometry: address bits, width, log2 column mux, spare rows and IOs, read latency */
#define ALB_MBIST_MCU_SRAM0_ADDR_W 12
#define ALB_MBIST_MCU_SRAM0_DATA_W 32
#define ALB_MBIST_MCU_SRAM0_MUX_LOG2 3
#define ALB_MBIST_MCU_SRAM0_SPARE_ROWS 2
#define ALB_MBIST_MCU_SRAM0_SPARE_IOS 1
#define ALB_MBIST_MCU_SRAM0_READ_LAT 1
#define ALB_MBIST_MCU_SRAM1_ADDR_W 12
#define ALB_MBIST_MCU_SRAM1_DATA_W 32
#define ALB_MBIST_MCU_SRAM1_MUX_LOG2 3
#define ALB_MBIST_MCU_SRAM1_SPARE_ROWS 2
#define ALB_MBIST_MCU_SRAM1_SPARE_IOS 1
#define ALB_MBIST_MCU_SRAM1_READ_LAT 2
#define ALB_MBIST_MCU_SRAM2_ADDR_W 10
#define ALB_MBIST_MCU_SRAM2_DATA_W 32
#define ALB_MBIST_MCU_SRAM2_MUX_LOG2 2
#define ALB_MBIST_MCU_SRAM2_SPARE_ROWS 1
#define ALB_MBIST_MCU_SRAM2_SPARE_IOS 1
#define ALB_MBIST_MCU_SRAM2_READ_LAT 1
#define ALB_MBIST_MCU_SRAM3_ADDR_W 8
#define ALB_MBIST_MCU_SRAM3_DATA_W 16
#define ALB_MBIST_MCU_SRAM3_MUX_LOG2 2
#define ALB_MBIST_MCU_SRAM3_SPARE_ROWS 0
#define ALB_MBIST_MCU_SRAM3_SPARE_IOS 0
#define ALB_MBIST_MCU_SRAM3_READ_LAT 1

/* CONFIG (update; capture: result) */
#define ALB_MBIST_MCU_CONFIG_LEN 20
#define ALB_MBIST_MCU_CONFIG_ALGO_LSB 0
#define ALB_MBIST_MCU_CONFIG_ALGO_W 3
#define ALB_MBIST_MCU_CONFIG_MEM_EN_LSB 3
#define ALB_MBIST_MCU_CONFIG_MEM_EN_W 4
#define ALB_MBIST_MCU_CONFIG_BG_LSB 7
#define ALB_MBIST_MCU_CONFIG_BG_W 3
#define ALB_MBIST_MCU_CONFIG_BG_SET_BIT 10
#define ALB_MBIST_MCU_CONFIG_ROW_FAST_BIT 11
#define ALB_MBIST_MCU_CONFIG_PAUSE_LSB 12
#define ALB_MBIST_MCU_CONFIG_PAUSE_W 5
#define ALB_MBIST_MCU_CONFIG_MODE_LSB 17
#define ALB_MBIST_MCU_CONFIG_MODE_W 2
#define ALB_MBIST_MCU_CONFIG_LOG_ALL_BIT 19

/* ALGO (update; capture: result) */
#define ALB_MBIST_MCU_ALGO_LEN 28
#define ALB_MBIST_MCU_ALGO_OP_LSB 0
#define ALB_MBIST_MCU_ALGO_OP_W 2
#define ALB_MBIST_MCU_ALGO_INDEX_LSB 2
#define ALB_MBIST_MCU_ALGO_INDEX_W 4
#define ALB_MBIST_MCU_ALGO_LAST_BIT 6
#define ALB_MBIST_MCU_ALGO_ELEM_LSB 7
#define ALB_MBIST_MCU_ALGO_ELEM_W 21

/* STATUS (capture) */
#define ALB_MBIST_MCU_STATUS_LEN 81
#define ALB_MBIST_MCU_STATUS_RESULT_LSB 0
#define ALB_MBIST_MCU_STATUS_RESULT_W 2
#define ALB_MBIST_MCU_STATUS_STATE_LSB 2
#define ALB_MBIST_MCU_STATUS_STATE_W 4
#define ALB_MBIST_MCU_STATUS_VERDICT_LSB 6
#define ALB_MBIST_MCU_STATUS_VERDICT_W 3
#define ALB_MBIST_MCU_STATUS_ERR_CODE_LSB 9
#define ALB_MBIST_MCU_STATUS_ERR_CODE_W 4
#define ALB_MBIST_MCU_STATUS_ACCESS_LSB 13
#define ALB_MBIST_MCU_STATUS_ACCESS_W 7
#define ALB_MBIST_MCU_STATUS_SOURCE_BIT 20
#define ALB_MBIST_MCU_STATUS_RUN_COUNT_LSB 21
#define ALB_MBIST_MCU_STATUS_RUN_COUNT_W 8
#define ALB_MBIST_MCU_STATUS_FUSE_ERR_BIT 29
#define ALB_MBIST_MCU_STATUS_PASS_BIT 30
#define ALB_MBIST_MCU_STATUS_MEM_LSB 31
#define ALB_MBIST_MCU_STATUS_MEM_W 20
#define ALB_MBIST_MCU_STATUS_FAILS_LSB 51
#define ALB_MBIST_MCU_STATUS_FAILS_W 16
#define ALB_MBIST_MCU_STATUS_LOG_LEVEL_LSB 67
#define ALB_MBIST_MCU_STATUS_LOG_LEVEL_W 5
#define ALB_MBIST_MCU_STATUS_LOG_OVF_BIT 72
#define ALB_MBIST_MCU_STATUS_PROGRESS_LSB 73
#define ALB_MBIST_MCU_STATUS_PROGRESS_W 8

/* DIAG (update: index, POP; capture: result, echo, data); a scan is DIAG_LEN long */
#define ALB_MBIST_MCU_DIAG_LEN 92
#define ALB_MBIST_MCU_DIAG_UPD_LEN 33
#define ALB_MBIST_MCU_DIAG_INDEX_LSB 0
#define ALB_MBIST_MCU_DIAG_INDEX_W 8
#define ALB_MBIST_MCU_DIAG_POP_BIT 8
#define ALB_MBIST_MCU_DIAG_POP_RUN_LSB 9
#define ALB_MBIST_MCU_DIAG_POP_RUN_W 8
#define ALB_MBIST_MCU_DIAG_POP_SEQ_LSB 17
#define ALB_MBIST_MCU_DIAG_POP_SEQ_W 16
#define ALB_MBIST_MCU_DIAG_RESULT_LSB 0
#define ALB_MBIST_MCU_DIAG_RESULT_W 2
#define ALB_MBIST_MCU_DIAG_ECHO_LSB 2
#define ALB_MBIST_MCU_DIAG_ECHO_W 8
#define ALB_MBIST_MCU_DIAG_DATA_LSB 10
#define ALB_MBIST_MCU_DIAG_DATA_W 82

/* Fail record, as a collar keeps it */
#define ALB_MBIST_MCU_FREC_W 55
#define ALB_MBIST_MCU_FREC_PASS_BIT 0
#define ALB_MBIST_MCU_FREC_ADDR_LSB 1
#define ALB_MBIST_MCU_FREC_ADDR_W 12
#define ALB_MBIST_MCU_FREC_VEC_LSB 13
#define ALB_MBIST_MCU_FREC_VEC_W 32
#define ALB_MBIST_MCU_FREC_ELEM_LSB 45
#define ALB_MBIST_MCU_FREC_ELEM_W 4
#define ALB_MBIST_MCU_FREC_OP_LSB 49
#define ALB_MBIST_MCU_FREC_OP_W 3
#define ALB_MBIST_MCU_FREC_BG_LSB 52
#define ALB_MBIST_MCU_FREC_BG_W 3

/* Fail log entry */
#define ALB_MBIST_MCU_LOG_W 73
#define ALB_MBIST_MCU_LOG_MEM_LSB 0
#define ALB_MBIST_MCU_LOG_MEM_W 2
#define ALB_MBIST_MCU_LOG_REC_LSB 2
#define ALB_MBIST_MCU_LOG_REC_W 55
#define ALB_MBIST_MCU_LOG_SEQ_LSB 57
#define ALB_MBIST_MCU_LOG_SEQ_W 16

/* DIAG items, bits of the data field */
#define ALB_MBIST_MCU_DLOG_W 82 /* log: valid, entry, run count */
#define ALB_MBIST_MCU_DLOG_VALID_BIT 0
#define ALB_MBIST_MCU_DLOG_ENTRY_LSB 1
#define ALB_MBIST_MCU_DLOG_ENTRY_W 73
#define ALB_MBIST_MCU_DLOG_RUN_LSB 74
#define ALB_MBIST_MCU_DLOG_RUN_W 8
#define ALB_MBIST_MCU_DCNT_W 32 /* counts: test pass, verify pass */
#define ALB_MBIST_MCU_DCNT_TEST_LSB 0
#define ALB_MBIST_MCU_DCNT_TEST_W 16
#define ALB_MBIST_MCU_DCNT_VERIFY_LSB 16
#define ALB_MBIST_MCU_DCNT_VERIFY_W 16
#define ALB_MBIST_MCU_DFIRST_W 56 /* first fail: valid, record */
#define ALB_MBIST_MCU_DFIRST_VALID_BIT 0
#define ALB_MBIST_MCU_DFIRST_REC_LSB 1
#define ALB_MBIST_MCU_DFIRST_REC_W 55
#define ALB_MBIST_MCU_DSOL_W 29 /* solution: valid, found, repair word */
#define ALB_MBIST_MCU_DSOL_VALID_BIT 0
#define ALB_MBIST_MCU_DSOL_FOUND_BIT 1
#define ALB_MBIST_MCU_DSOL_WORD_LSB 2
#define ALB_MBIST_MCU_DSOL_WORD_W 27

/* Repair word: apply, then per spare row slot {en, row}, then per spare IO slot {en, IO} */
#define ALB_MBIST_MCU_RWORD_W 27
#define ALB_MBIST_MCU_RW_APPLY_BIT 0
#define ALB_MBIST_MCU_RW_ROWS_LSB 1
#define ALB_MBIST_MCU_RW_ROW_SLOT_W 10
#define ALB_MBIST_MCU_RW_IOS_LSB 21
#define ALB_MBIST_MCU_RW_IO_SLOT_W 6

/* REPAIR (update: SRAM, write flag, word; capture: result, echo, register, unverified) */
#define ALB_MBIST_MCU_REPAIR_LEN 32
#define ALB_MBIST_MCU_REPAIR_UPD_LEN 30
#define ALB_MBIST_MCU_REPAIR_MEM_LSB 0
#define ALB_MBIST_MCU_REPAIR_MEM_W 2
#define ALB_MBIST_MCU_REPAIR_WRITE_BIT 2
#define ALB_MBIST_MCU_REPAIR_WORD_LSB 3
#define ALB_MBIST_MCU_REPAIR_WORD_W 27
#define ALB_MBIST_MCU_REPAIR_RESULT_LSB 0
#define ALB_MBIST_MCU_REPAIR_RESULT_W 2
#define ALB_MBIST_MCU_REPAIR_ECHO_LSB 2
#define ALB_MBIST_MCU_REPAIR_ECHO_W 2
#define ALB_MBIST_MCU_REPAIR_REG_LSB 4
#define ALB_MBIST_MCU_REPAIR_REG_W 27
#define ALB_MBIST_MCU_REPAIR_UNVERIFIED_BIT 31

/* ================================================================ pad: one SRAM */
#define ALB_MBIST_PAD_NUM_MEMS 1
#define ALB_MBIST_PAD_ADDR_W 8
#define ALB_MBIST_PAD_DATA_W 8
#define ALB_MBIST_PAD_ROW_W 6
#define ALB_MBIST_PAD_IO_W 3
#define ALB_MBIST_PAD_MEM_IDX_W 1
#define ALB_MBIST_PAD_SPARE_ROWS_MAX 1
#define ALB_MBIST_PAD_SPARE_IOS_MAX 1
#define ALB_MBIST_PAD_USER_ELEMENTS 8
#define ALB_MBIST_PAD_USER_IDX_W 3
#define ALB_MBIST_PAD_FAIL_LOG_DEPTH 4
#define ALB_MBIST_PAD_LOG_CNT_W 3
#define ALB_MBIST_PAD_BG_IDX_MAX 3

#define ALB_MBIST_PAD_SRAM0_ADDR_W 8
#define ALB_MBIST_PAD_SRAM0_DATA_W 8
#define ALB_MBIST_PAD_SRAM0_MUX_LOG2 2
#define ALB_MBIST_PAD_SRAM0_SPARE_ROWS 1
#define ALB_MBIST_PAD_SRAM0_SPARE_IOS 1
#define ALB_MBIST_PAD_SRAM0_READ_LAT 1

/* CONFIG (update; capture: result) */
#define ALB_MBIST_PAD_CONFIG_LEN 17
#define ALB_MBIST_PAD_CONFIG_ALGO_LSB 0
#define ALB_MBIST_PAD_CONFIG_ALGO_W 3
#define ALB_MBIST_PAD_CONFIG_MEM_EN_LSB 3
#define ALB_MBIST_PAD_CONFIG_MEM_EN_W 1
#define ALB_MBIST_PAD_CONFIG_BG_LSB 4
#define ALB_MBIST_PAD_CONFIG_BG_W 3
#define ALB_MBIST_PAD_CONFIG_BG_SET_BIT 7
#define ALB_MBIST_PAD_CONFIG_ROW_FAST_BIT 8
#define ALB_MBIST_PAD_CONFIG_PAUSE_LSB 9
#define ALB_MBIST_PAD_CONFIG_PAUSE_W 5
#define ALB_MBIST_PAD_CONFIG_MODE_LSB 14
#define ALB_MBIST_PAD_CONFIG_MODE_W 2
#define ALB_MBIST_PAD_CONFIG_LOG_ALL_BIT 16

/* ALGO (update; capture: result) */
#define ALB_MBIST_PAD_ALGO_LEN 27
#define ALB_MBIST_PAD_ALGO_OP_LSB 0
#define ALB_MBIST_PAD_ALGO_OP_W 2
#define ALB_MBIST_PAD_ALGO_INDEX_LSB 2
#define ALB_MBIST_PAD_ALGO_INDEX_W 3
#define ALB_MBIST_PAD_ALGO_LAST_BIT 5
#define ALB_MBIST_PAD_ALGO_ELEM_LSB 6
#define ALB_MBIST_PAD_ALGO_ELEM_W 21

/* STATUS (capture) */
#define ALB_MBIST_PAD_STATUS_LEN 64
#define ALB_MBIST_PAD_STATUS_RESULT_LSB 0
#define ALB_MBIST_PAD_STATUS_RESULT_W 2
#define ALB_MBIST_PAD_STATUS_STATE_LSB 2
#define ALB_MBIST_PAD_STATUS_STATE_W 4
#define ALB_MBIST_PAD_STATUS_VERDICT_LSB 6
#define ALB_MBIST_PAD_STATUS_VERDICT_W 3
#define ALB_MBIST_PAD_STATUS_ERR_CODE_LSB 9
#define ALB_MBIST_PAD_STATUS_ERR_CODE_W 4
#define ALB_MBIST_PAD_STATUS_ACCESS_LSB 13
#define ALB_MBIST_PAD_STATUS_ACCESS_W 7
#define ALB_MBIST_PAD_STATUS_SOURCE_BIT 20
#define ALB_MBIST_PAD_STATUS_RUN_COUNT_LSB 21
#define ALB_MBIST_PAD_STATUS_RUN_COUNT_W 8
#define ALB_MBIST_PAD_STATUS_FUSE_ERR_BIT 29
#define ALB_MBIST_PAD_STATUS_PASS_BIT 30
#define ALB_MBIST_PAD_STATUS_MEM_LSB 31
#define ALB_MBIST_PAD_STATUS_MEM_W 5
#define ALB_MBIST_PAD_STATUS_FAILS_LSB 36
#define ALB_MBIST_PAD_STATUS_FAILS_W 16
#define ALB_MBIST_PAD_STATUS_LOG_LEVEL_LSB 52
#define ALB_MBIST_PAD_STATUS_LOG_LEVEL_W 3
#define ALB_MBIST_PAD_STATUS_LOG_OVF_BIT 55
#define ALB_MBIST_PAD_STATUS_PROGRESS_LSB 56
#define ALB_MBIST_PAD_STATUS_PROGRESS_W 8

/* DIAG (update: index, POP; capture: result, echo, data); a scan is DIAG_LEN long */
#define ALB_MBIST_PAD_DIAG_LEN 63
#define ALB_MBIST_PAD_DIAG_UPD_LEN 33
#define ALB_MBIST_PAD_DIAG_INDEX_LSB 0
#define ALB_MBIST_PAD_DIAG_INDEX_W 8
#define ALB_MBIST_PAD_DIAG_POP_BIT 8
#define ALB_MBIST_PAD_DIAG_POP_RUN_LSB 9
#define ALB_MBIST_PAD_DIAG_POP_RUN_W 8
#define ALB_MBIST_PAD_DIAG_POP_SEQ_LSB 17
#define ALB_MBIST_PAD_DIAG_POP_SEQ_W 16
#define ALB_MBIST_PAD_DIAG_RESULT_LSB 0
#define ALB_MBIST_PAD_DIAG_RESULT_W 2
#define ALB_MBIST_PAD_DIAG_ECHO_LSB 2
#define ALB_MBIST_PAD_DIAG_ECHO_W 8
#define ALB_MBIST_PAD_DIAG_DATA_LSB 10
#define ALB_MBIST_PAD_DIAG_DATA_W 53

/* Fail record, as a collar keeps it */
#define ALB_MBIST_PAD_FREC_W 27
#define ALB_MBIST_PAD_FREC_PASS_BIT 0
#define ALB_MBIST_PAD_FREC_ADDR_LSB 1
#define ALB_MBIST_PAD_FREC_ADDR_W 8
#define ALB_MBIST_PAD_FREC_VEC_LSB 9
#define ALB_MBIST_PAD_FREC_VEC_W 8
#define ALB_MBIST_PAD_FREC_ELEM_LSB 17
#define ALB_MBIST_PAD_FREC_ELEM_W 4
#define ALB_MBIST_PAD_FREC_OP_LSB 21
#define ALB_MBIST_PAD_FREC_OP_W 3
#define ALB_MBIST_PAD_FREC_BG_LSB 24
#define ALB_MBIST_PAD_FREC_BG_W 3

/* Fail log entry */
#define ALB_MBIST_PAD_LOG_W 44
#define ALB_MBIST_PAD_LOG_MEM_LSB 0
#define ALB_MBIST_PAD_LOG_MEM_W 1
#define ALB_MBIST_PAD_LOG_REC_LSB 1
#define ALB_MBIST_PAD_LOG_REC_W 27
#define ALB_MBIST_PAD_LOG_SEQ_LSB 28
#define ALB_MBIST_PAD_LOG_SEQ_W 16

/* DIAG items, bits of the data field */
#define ALB_MBIST_PAD_DLOG_W 53 /* log: valid, entry, run count */
#define ALB_MBIST_PAD_DLOG_VALID_BIT 0
#define ALB_MBIST_PAD_DLOG_ENTRY_LSB 1
#define ALB_MBIST_PAD_DLOG_ENTRY_W 44
#define ALB_MBIST_PAD_DLOG_RUN_LSB 45
#define ALB_MBIST_PAD_DLOG_RUN_W 8
#define ALB_MBIST_PAD_DCNT_W 32 /* counts: test pass, verify pass */
#define ALB_MBIST_PAD_DCNT_TEST_LSB 0
#define ALB_MBIST_PAD_DCNT_TEST_W 16
#define ALB_MBIST_PAD_DCNT_VERIFY_LSB 16
#define ALB_MBIST_PAD_DCNT_VERIFY_W 16
#define ALB_MBIST_PAD_DFIRST_W 28 /* first fail: valid, record */
#define ALB_MBIST_PAD_DFIRST_VALID_BIT 0
#define ALB_MBIST_PAD_DFIRST_REC_LSB 1
#define ALB_MBIST_PAD_DFIRST_REC_W 27
#define ALB_MBIST_PAD_DSOL_W 14 /* solution: valid, found, repair word */
#define ALB_MBIST_PAD_DSOL_VALID_BIT 0
#define ALB_MBIST_PAD_DSOL_FOUND_BIT 1
#define ALB_MBIST_PAD_DSOL_WORD_LSB 2
#define ALB_MBIST_PAD_DSOL_WORD_W 12

/* Repair word: apply, then per spare row slot {en, row}, then per spare IO slot {en, IO} */
#define ALB_MBIST_PAD_RWORD_W 12
#define ALB_MBIST_PAD_RW_APPLY_BIT 0
#define ALB_MBIST_PAD_RW_ROWS_LSB 1
#define ALB_MBIST_PAD_RW_ROW_SLOT_W 7
#define ALB_MBIST_PAD_RW_IOS_LSB 8
#define ALB_MBIST_PAD_RW_IO_SLOT_W 4

/* REPAIR (update: SRAM, write flag, word; capture: result, echo, register, unverified) */
#define ALB_MBIST_PAD_REPAIR_LEN 16
#define ALB_MBIST_PAD_REPAIR_UPD_LEN 14
#define ALB_MBIST_PAD_REPAIR_MEM_LSB 0
#define ALB_MBIST_PAD_REPAIR_MEM_W 1
#define ALB_MBIST_PAD_REPAIR_WRITE_BIT 1
#define ALB_MBIST_PAD_REPAIR_WORD_LSB 2
#define ALB_MBIST_PAD_REPAIR_WORD_W 12
#define ALB_MBIST_PAD_REPAIR_RESULT_LSB 0
#define ALB_MBIST_PAD_REPAIR_RESULT_W 2
#define ALB_MBIST_PAD_REPAIR_ECHO_LSB 2
#define ALB_MBIST_PAD_REPAIR_ECHO_W 1
#define ALB_MBIST_PAD_REPAIR_REG_LSB 3
#define ALB_MBIST_PAD_REPAIR_REG_W 12
#define ALB_MBIST_PAD_REPAIR_UNVERIFIED_BIT 15

#endif /* ALB_MBIST_REGS_H */
