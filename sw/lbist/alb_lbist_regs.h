/* Alphecca-LBIST register map for software: IR codes, codes and flags, and the JTAG data
 * register layouts of the mcu and pad configurations (bit 0 is shifted first, LSB nearest TDO). */
#ifndef ALB_LBIST_REGS_H
#define ALB_LBIST_REGS_H

/* ---------------------------------------------------------------- instruction register */
#define ALB_IR_LEN 5
#define ALB_IR_IDCODE 0x01u
#define ALB_IR_CONFIG 0x08u
#define ALB_IR_MASK 0x09u
#define ALB_IR_EXPECT 0x0Au
#define ALB_IR_CONTROL 0x0Bu
#define ALB_IR_STATUS 0x0Cu
#define ALB_IR_DIAG 0x0Du
#define ALB_IR_CHAINLEN 0x0Eu
#define ALB_IR_BYPASS 0x1Fu  /* and every undefined code */
#define ALB_IR_CAPTURE 0x01u /* loaded in Capture-IR */

#define ALB_IDCODE 0x1A1B0001u
#define ALB_IDCODE_LEN 32
#define ALB_BYPASS_LEN 1

/* ---------------------------------------------------------------- result field, bits [1:0] of every private DR */
#define ALB_RESULT_LSB 0
#define ALB_RESULT_W 2
#define ALB_RES_OK 0u
#define ALB_RES_DROPPED_BUSY 1u
#define ALB_RES_DROPPED_SHORT 2u

/* ---------------------------------------------------------------- run states (STATUS.state) */
#define ALB_ST_IDLE 0u
#define ALB_ST_CHECK 1u
#define ALB_ST_FLUSH_PRE 2u
#define ALB_ST_LOAD 3u
#define ALB_ST_CAPTURE 4u
#define ALB_ST_SHIFT 5u
#define ALB_ST_FLUSH_POST 6u
#define ALB_ST_COMPARE 7u
#define ALB_ST_DONE 8u
#define ALB_ST_ABORT 9u

/* ---------------------------------------------------------------- verdict */
#define ALB_VERDICT_NONE 0u
#define ALB_VERDICT_PASS 1u
#define ALB_VERDICT_FAIL 2u
#define ALB_VERDICT_ERROR 3u

/* ---------------------------------------------------------------- error codes; also the DIAG chain code */
#define ALB_ERR_NONE 0u
#define ALB_ERR_ZERO_PATTERNS 1u
#define ALB_ERR_BAD_CHAIN_LEN 2u
#define ALB_ERR_ZERO_SEED 3u
#define ALB_ERR_BAD_POLY 4u
#define ALB_ERR_BAD_CKPT 5u
#define ALB_ERR_ACCESS 6u
#define ALB_ERR_STUCK0 7u
#define ALB_ERR_STUCK1 8u
#define ALB_ERR_INVERTED 9u
#define ALB_ERR_LONG 10u
#define ALB_ERR_BAD_SEQUENCE 11u
#define ALB_ERR_SHORT 12u
#define ALB_ERR_ABORTED 13u

#define ALB_ERR_PHASE_PRE 0u
#define ALB_ERR_PHASE_POST 1u

/* ---------------------------------------------------------------- access flags (STATUS.access) */
#define ALB_ACC_LOST_WRITE_BIT 0
#define ALB_ACC_WRITE_BUSY_BIT 1
#define ALB_ACC_MASK_FULL_BIT 2
#define ALB_ACC_TAP_RESET_BIT 3
#define ALB_ACC_LOST_WRITE 0x1u
#define ALB_ACC_WRITE_BUSY 0x2u
#define ALB_ACC_MASK_FULL 0x4u
#define ALB_ACC_TAP_RESET 0x8u

/* ---------------------------------------------------------------- MASK ops */
#define ALB_MASK_OP_NOP 0u
#define ALB_MASK_OP_ADD 1u
#define ALB_MASK_OP_CLEAR 2u

/* ---------------------------------------------------------------- CONTROL DR (both configurations) */
#define ALB_CTL_RUN_BIT 0
#define ALB_CTL_STOP_BIT 1
#define ALB_CTL_CLEAR_BIT 2
#define ALB_CTL_LEN 3

/* ---------------------------------------------------------------- DIAG item index: class in [7:6], number in [5:0] */
#define ALB_DIAG_IDX_W 8
#define ALB_DIAG_CLASS_LSB 6
#define ALB_DIAG_CLASS_W 2
#define ALB_DIAG_NUM_LSB 0
#define ALB_DIAG_NUM_W 6
#define ALB_DIAG_CLASS_CHAIN 0u
#define ALB_DIAG_CLASS_CKPT 1u
#define ALB_DIAG_CLASS_FINAL 2u

/* ================================================================ mcu: 32 chains x 1024, 64-bit PRPG and MISR */
#define ALB_MCU_NUM_CHAINS 32
#define ALB_MCU_MAX_CHAIN_LEN 1024
#define ALB_MCU_PRPG_W 64
#define ALB_MCU_MISR_W 64
#define ALB_MCU_NUM_DOMAINS 4
#define ALB_MCU_MASK_ENTRIES 32
#define ALB_MCU_CKPT_DEPTH 16
#define ALB_MCU_PATTERN_W 16
#define ALB_MCU_MISR_POLY 0x000000000000001Bull /* x^64 + x^4 + x^3 + x + 1, x^64 implicit */
#define ALB_MCU_FLUSH_SHIFTS 7252

/* CONFIG (update) */
#define ALB_MCU_CONFIG_LEN 165
#define ALB_MCU_CONFIG_PATTERNS_LSB 0
#define ALB_MCU_CONFIG_PATTERNS_W 16
#define ALB_MCU_CONFIG_SEED_LSB 16
#define ALB_MCU_CONFIG_SEED_W 64
#define ALB_MCU_CONFIG_POLY_LSB 80
#define ALB_MCU_CONFIG_POLY_W 64
#define ALB_MCU_CONFIG_CHAIN_LEN_LSB 144
#define ALB_MCU_CONFIG_CHAIN_LEN_W 11
#define ALB_MCU_CONFIG_SHIFT_DIV_LSB 155
#define ALB_MCU_CONFIG_SHIFT_DIV_W 4
#define ALB_MCU_CONFIG_CKPT_LOG2_LSB 159
#define ALB_MCU_CONFIG_CKPT_LOG2_W 4
#define ALB_MCU_CONFIG_SETTLE_LSB 163
#define ALB_MCU_CONFIG_SETTLE_W 2

/* MASK (update) */
#define ALB_MCU_MASK_LEN 39
#define ALB_MCU_MASK_OP_LSB 0
#define ALB_MCU_MASK_OP_W 2
#define ALB_MCU_MASK_CHAIN_LSB 2
#define ALB_MCU_MASK_CHAIN_W 5
#define ALB_MCU_MASK_FIRST_LSB 7
#define ALB_MCU_MASK_FIRST_W 16
#define ALB_MCU_MASK_LAST_LSB 23
#define ALB_MCU_MASK_LAST_W 16

/* EXPECT (update) */
#define ALB_MCU_EXPECT_LEN 69
#define ALB_MCU_EXPECT_FINAL_BIT 0
#define ALB_MCU_EXPECT_INDEX_LSB 1
#define ALB_MCU_EXPECT_INDEX_W 4
#define ALB_MCU_EXPECT_SIG_LSB 5
#define ALB_MCU_EXPECT_SIG_W 64

/* CHAINLEN (update): expected length of one chain, 0 = the configured length */
#define ALB_MCU_CHAINLEN_LEN 16
#define ALB_MCU_CHAINLEN_CHAIN_LSB 0
#define ALB_MCU_CHAINLEN_CHAIN_W 5
#define ALB_MCU_CHAINLEN_LENGTH_LSB 5
#define ALB_MCU_CHAINLEN_LENGTH_W 11

/* CONTROL (update) */
#define ALB_MCU_CONTROL_LEN 3

/* STATUS (capture) */
#define ALB_MCU_STATUS_LEN 75
#define ALB_MCU_STATUS_RESULT_LSB 0
#define ALB_MCU_STATUS_RESULT_W 2
#define ALB_MCU_STATUS_STATE_LSB 2
#define ALB_MCU_STATUS_STATE_W 4
#define ALB_MCU_STATUS_VERDICT_LSB 6
#define ALB_MCU_STATUS_VERDICT_W 2
#define ALB_MCU_STATUS_ERR_CODE_LSB 8
#define ALB_MCU_STATUS_ERR_CODE_W 4
#define ALB_MCU_STATUS_ERR_CHAIN_LSB 12
#define ALB_MCU_STATUS_ERR_CHAIN_W 5
#define ALB_MCU_STATUS_ERR_PHASE_BIT 17
#define ALB_MCU_STATUS_FAIL_FINAL_BIT 18
#define ALB_MCU_STATUS_FAIL_CKPT_LSB 19
#define ALB_MCU_STATUS_FAIL_CKPT_W 4
#define ALB_MCU_STATUS_WIN_FIRST_LSB 23
#define ALB_MCU_STATUS_WIN_FIRST_W 16
#define ALB_MCU_STATUS_WIN_LAST_LSB 39
#define ALB_MCU_STATUS_WIN_LAST_W 16
#define ALB_MCU_STATUS_ACCESS_LSB 55
#define ALB_MCU_STATUS_ACCESS_W 4
#define ALB_MCU_STATUS_PROGRESS_LSB 59
#define ALB_MCU_STATUS_PROGRESS_W 16

/* DIAG (update: index; capture: result, echo, data) */
#define ALB_MCU_DIAG_LEN 75
#define ALB_MCU_DIAG_INDEX_LSB 0
#define ALB_MCU_DIAG_INDEX_W 8
#define ALB_MCU_DIAG_RESULT_LSB 0
#define ALB_MCU_DIAG_RESULT_W 2
#define ALB_MCU_DIAG_ECHO_LSB 2
#define ALB_MCU_DIAG_ECHO_W 8
#define ALB_MCU_DIAG_DATA_LSB 10
#define ALB_MCU_DIAG_DATA_W 65

/* DIAG items, bits of the data field */
#define ALB_MCU_DITEM_LEN_LSB 0 /* chain: measured length */
#define ALB_MCU_DITEM_LEN_W 11
#define ALB_MCU_DITEM_CODE_LSB 11 /* chain: ALB_ERR_* code of the last flush */
#define ALB_MCU_DITEM_CODE_W 4
#define ALB_MCU_DITEM_SIG_LSB 0 /* checkpoint and final: signature */
#define ALB_MCU_DITEM_SIG_W 64
#define ALB_MCU_DITEM_VALID_BIT 64

/* ================================================================ pad: 4 chains x 64, 32-bit PRPG and MISR */
#define ALB_PAD_NUM_CHAINS 4
#define ALB_PAD_MAX_CHAIN_LEN 64
#define ALB_PAD_PRPG_W 32
#define ALB_PAD_MISR_W 32
#define ALB_PAD_NUM_DOMAINS 1
#define ALB_PAD_MASK_ENTRIES 4
#define ALB_PAD_CKPT_DEPTH 8
#define ALB_PAD_PATTERN_W 16
#define ALB_PAD_MISR_POLY 0x00400007ull /* x^32 + x^22 + x^2 + x + 1, x^32 implicit */
#define ALB_PAD_FLUSH_SHIFTS 310

/* CONFIG (update) */
#define ALB_PAD_CONFIG_LEN 97
#define ALB_PAD_CONFIG_PATTERNS_LSB 0
#define ALB_PAD_CONFIG_PATTERNS_W 16
#define ALB_PAD_CONFIG_SEED_LSB 16
#define ALB_PAD_CONFIG_SEED_W 32
#define ALB_PAD_CONFIG_POLY_LSB 48
#define ALB_PAD_CONFIG_POLY_W 32
#define ALB_PAD_CONFIG_CHAIN_LEN_LSB 80
#define ALB_PAD_CONFIG_CHAIN_LEN_W 7
#define ALB_PAD_CONFIG_SHIFT_DIV_LSB 87
#define ALB_PAD_CONFIG_SHIFT_DIV_W 4
#define ALB_PAD_CONFIG_CKPT_LOG2_LSB 91
#define ALB_PAD_CONFIG_CKPT_LOG2_W 4
#define ALB_PAD_CONFIG_SETTLE_LSB 95
#define ALB_PAD_CONFIG_SETTLE_W 2

/* MASK (update) */
#define ALB_PAD_MASK_LEN 36
#define ALB_PAD_MASK_OP_LSB 0
#define ALB_PAD_MASK_OP_W 2
#define ALB_PAD_MASK_CHAIN_LSB 2
#define ALB_PAD_MASK_CHAIN_W 2
#define ALB_PAD_MASK_FIRST_LSB 4
#define ALB_PAD_MASK_FIRST_W 16
#define ALB_PAD_MASK_LAST_LSB 20
#define ALB_PAD_MASK_LAST_W 16

/* EXPECT (update) */
#define ALB_PAD_EXPECT_LEN 36
#define ALB_PAD_EXPECT_FINAL_BIT 0
#define ALB_PAD_EXPECT_INDEX_LSB 1
#define ALB_PAD_EXPECT_INDEX_W 3
#define ALB_PAD_EXPECT_SIG_LSB 4
#define ALB_PAD_EXPECT_SIG_W 32

/* CHAINLEN (update): expected length of one chain, 0 = the configured length */
#define ALB_PAD_CHAINLEN_LEN 9
#define ALB_PAD_CHAINLEN_CHAIN_LSB 0
#define ALB_PAD_CHAINLEN_CHAIN_W 2
#define ALB_PAD_CHAINLEN_LENGTH_LSB 2
#define ALB_PAD_CHAINLEN_LENGTH_W 7

/* CONTROL (update) */
#define ALB_PAD_CONTROL_LEN 3

/* STATUS (capture) */
#define ALB_PAD_STATUS_LEN 71
#define ALB_PAD_STATUS_RESULT_LSB 0
#define ALB_PAD_STATUS_RESULT_W 2
#define ALB_PAD_STATUS_STATE_LSB 2
#define ALB_PAD_STATUS_STATE_W 4
#define ALB_PAD_STATUS_VERDICT_LSB 6
#define ALB_PAD_STATUS_VERDICT_W 2
#define ALB_PAD_STATUS_ERR_CODE_LSB 8
#define ALB_PAD_STATUS_ERR_CODE_W 4
#define ALB_PAD_STATUS_ERR_CHAIN_LSB 12
#define ALB_PAD_STATUS_ERR_CHAIN_W 2
#define ALB_PAD_STATUS_ERR_PHASE_BIT 14
#define ALB_PAD_STATUS_FAIL_FINAL_BIT 15
#define ALB_PAD_STATUS_FAIL_CKPT_LSB 16
#define ALB_PAD_STATUS_FAIL_CKPT_W 3
#define ALB_PAD_STATUS_WIN_FIRST_LSB 19
#define ALB_PAD_STATUS_WIN_FIRST_W 16
#define ALB_PAD_STATUS_WIN_LAST_LSB 35
#define ALB_PAD_STATUS_WIN_LAST_W 16
#define ALB_PAD_STATUS_ACCESS_LSB 51
#define ALB_PAD_STATUS_ACCESS_W 4
#define ALB_PAD_STATUS_PROGRESS_LSB 55
#define ALB_PAD_STATUS_PROGRESS_W 16

/* DIAG (update: index; capture: result, echo, data) */
#define ALB_PAD_DIAG_LEN 43
#define ALB_PAD_DIAG_INDEX_LSB 0
#define ALB_PAD_DIAG_INDEX_W 8
#define ALB_PAD_DIAG_RESULT_LSB 0
#define ALB_PAD_DIAG_RESULT_W 2
#define ALB_PAD_DIAG_ECHO_LSB 2
#define ALB_PAD_DIAG_ECHO_W 8
#define ALB_PAD_DIAG_DATA_LSB 10
#define ALB_PAD_DIAG_DATA_W 33

/* DIAG items, bits of the data field */
#define ALB_PAD_DITEM_LEN_LSB 0 /* chain: measured length */
#define ALB_PAD_DITEM_LEN_W 7
#define ALB_PAD_DITEM_CODE_LSB 7 /* chain: ALB_ERR_* code of the last flush */
#define ALB_PAD_DITEM_CODE_W 4
#define ALB_PAD_DITEM_SIG_LSB 0 /* checkpoint and final: signature */
#define ALB_PAD_DITEM_SIG_W 32
#define ALB_PAD_DITEM_VALID_BIT 32

#endif /* ALB_LBIST_REGS_H */
