/* Prints "NAME VALUE" for every constant of sw/lbist/alb_lbist_regs.h that applies to one
 * configuration (mcu or pad), with the ALB_ and ALB_<CFG>_ prefixes dropped. */
#include <stdio.h>
#include <string.h>

#include "alb_lbist_regs.h"

#define COMMON_NAMES(X)                                                                        \
  X(IR_LEN) X(IR_IDCODE) X(IR_CONFIG) X(IR_MASK) X(IR_EXPECT) X(IR_CONTROL) X(IR_STATUS)       \
  X(IR_DIAG) X(IR_CHAINLEN) X(IR_BYPASS) X(IR_CAPTURE) X(IDCODE) X(IDCODE_LEN) X(BYPASS_LEN)   \
  X(RESULT_LSB) X(RESULT_W) X(RES_OK) X(RES_DROPPED_BUSY) X(RES_DROPPED_SHORT)                 \
  X(ST_IDLE) X(ST_CHECK) X(ST_FLUSH_PRE) X(ST_LOAD) X(ST_CAPTURE) X(ST_SHIFT)                  \
  X(ST_FLUSH_POST) X(ST_COMPARE) X(ST_DONE) X(ST_ABORT)                                        \
  X(VERDICT_NONE) X(VERDICT_PASS) X(VERDICT_FAIL) X(VERDICT_ERROR)                             \
  X(ERR_NONE) X(ERR_ZERO_PATTERNS) X(ERR_BAD_CHAIN_LEN) X(ERR_ZERO_SEED) X(ERR_BAD_POLY)       \
  X(ERR_BAD_CKPT) X(ERR_ACCESS) X(ERR_STUCK0) X(ERR_STUCK1) X(ERR_INVERTED) X(ERR_LONG)        \
  X(ERR_BAD_SEQUENCE) X(ERR_SHORT) X(ERR_ABORTED) X(ERR_PHASE_PRE) X(ERR_PHASE_POST)           \
  X(ACC_LOST_WRITE_BIT) X(ACC_WRITE_BUSY_BIT) X(ACC_MASK_FULL_BIT) X(ACC_TAP_RESET_BIT)        \
  X(ACC_LOST_WRITE) X(ACC_WRITE_BUSY) X(ACC_MASK_FULL) X(ACC_TAP_RESET)                        \
  X(MASK_OP_NOP) X(MASK_OP_ADD) X(MASK_OP_CLEAR)                                               \
  X(CTL_RUN_BIT) X(CTL_STOP_BIT) X(CTL_CLEAR_BIT) X(CTL_LEN)                                   \
  X(DIAG_IDX_W) X(DIAG_CLASS_LSB) X(DIAG_CLASS_W) X(DIAG_NUM_LSB) X(DIAG_NUM_W)                \
  X(DIAG_CLASS_CHAIN) X(DIAG_CLASS_CKPT) X(DIAG_CLASS_FINAL)

#define CONFIG_NAMES(X, P)                                                                     \
  X(P, NUM_CHAINS) X(P, MAX_CHAIN_LEN) X(P, PRPG_W) X(P, MISR_W) X(P, NUM_DOMAINS)             \
  X(P, MASK_ENTRIES) X(P, CKPT_DEPTH) X(P, PATTERN_W) X(P, MISR_POLY) X(P, FLUSH_SHIFTS)       \
  X(P, CONFIG_LEN) X(P, CONFIG_PATTERNS_LSB) X(P, CONFIG_PATTERNS_W) X(P, CONFIG_SEED_LSB)     \
  X(P, CONFIG_SEED_W) X(P, CONFIG_POLY_LSB) X(P, CONFIG_POLY_W) X(P, CONFIG_CHAIN_LEN_LSB)     \
  X(P, CONFIG_CHAIN_LEN_W) X(P, CONFIG_SHIFT_DIV_LSB) X(P, CONFIG_SHIFT_DIV_W)                 \
  X(P, CONFIG_CKPT_LOG2_LSB) X(P, CONFIG_CKPT_LOG2_W) X(P, CONFIG_SETTLE_LSB)                  \
  X(P, CONFIG_SETTLE_W)                                                                        \
  X(P, MASK_LEN) X(P, MASK_OP_LSB) X(P, MASK_OP_W) X(P, MASK_CHAIN_LSB) X(P, MASK_CHAIN_W)     \
  X(P, MASK_FIRST_LSB) X(P, MASK_FIRST_W) X(P, MASK_LAST_LSB) X(P, MASK_LAST_W)                \
  X(P, EXPECT_LEN) X(P, EXPECT_FINAL_BIT) X(P, EXPECT_INDEX_LSB) X(P, EXPECT_INDEX_W)          \
  X(P, EXPECT_SIG_LSB) X(P, EXPECT_SIG_W) X(P, CONTROL_LEN)                                    \
  X(P, CHAINLEN_LEN) X(P, CHAINLEN_CHAIN_LSB) X(P, CHAINLEN_CHAIN_W) X(P, CHAINLEN_LENGTH_LSB) \
  X(P, CHAINLEN_LENGTH_W)                                                                      \
  X(P, STATUS_LEN) X(P, STATUS_RESULT_LSB) X(P, STATUS_RESULT_W) X(P, STATUS_STATE_LSB)        \
  X(P, STATUS_STATE_W) X(P, STATUS_VERDICT_LSB) X(P, STATUS_VERDICT_W)                         \
  X(P, STATUS_ERR_CODE_LSB) X(P, STATUS_ERR_CODE_W) X(P, STATUS_ERR_CHAIN_LSB)                 \
  X(P, STATUS_ERR_CHAIN_W) X(P, STATUS_ERR_PHASE_BIT) X(P, STATUS_FAIL_FINAL_BIT)              \
  X(P, STATUS_FAIL_CKPT_LSB) X(P, STATUS_FAIL_CKPT_W) X(P, STATUS_WIN_FIRST_LSB)               \
  X(P, STATUS_WIN_FIRST_W) X(P, STATUS_WIN_LAST_LSB) X(P, STATUS_WIN_LAST_W)                   \
  X(P, STATUS_ACCESS_LSB) X(P, STATUS_ACCESS_W) X(P, STATUS_PROGRESS_LSB)                      \
  X(P, STATUS_PROGRESS_W)                                                                      \
  X(P, DIAG_LEN) X(P, DIAG_INDEX_LSB) X(P, DIAG_INDEX_W) X(P, DIAG_RESULT_LSB)                 \
  X(P, DIAG_RESULT_W) X(P, DIAG_ECHO_LSB) X(P, DIAG_ECHO_W) X(P, DIAG_DATA_LSB)                \
  X(P, DIAG_DATA_W) X(P, DITEM_LEN_LSB) X(P, DITEM_LEN_W) X(P, DITEM_CODE_LSB)                 \
  X(P, DITEM_CODE_W) X(P, DITEM_SIG_LSB) X(P, DITEM_SIG_W) X(P, DITEM_VALID_BIT)

#define PRINT_COMMON(N) printf("%s %llu\n", #N, (unsigned long long)(ALB_##N));
#define PRINT_CONFIG(P, N) printf("%s %llu\n", #N, (unsigned long long)(ALB_##P##_##N));

int main(int argc, char **argv) {
  if (argc != 2 || (strcmp(argv[1], "mcu") != 0 && strcmp(argv[1], "pad") != 0)) {
    fprintf(stderr, "regs_dump: give mcu or pad\n");
    return 2;
  }
  COMMON_NAMES(PRINT_COMMON)
  if (strcmp(argv[1], "mcu") == 0) {
    CONFIG_NAMES(PRINT_CONFIG, MCU)
  } else {
    CONFIG_NAMES(PRINT_CONFIG, PAD)
  }
  return 0;
}
