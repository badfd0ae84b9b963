/* Neapolis-MBIST register map */

#ifndef NMB_REGS_H
#define NMB_REGS_H

#include <stdint.h>

/* Field helpers */
#define NMB_FIELD_GET(reg, name) (((reg) >> name##_SHIFT) & name##_MASK)
#define NMB_FIELD_PUT(name, value) (((value) & name##_MASK) << name##_SHIFT)
#define NMB_FIELD_PUT64(name, value) \
  (((uint64_t)(value) & (uint64_t)name##_MASK) << name##_SHIFT)

/* Register offsets */
#define NMB_REG_ID 0x000u
#define NMB_REG_BUILD 0x004u
#define NMB_REG_CMD_LO 0x008u
#define NMB_REG_CMD_HI 0x00Cu
#define NMB_REG_RES_LO 0x010u
#define NMB_REG_RES_HI 0x014u
#define NMB_REG_STATUS 0x018u
#define NMB_REG_IRQ_STATUS 0x01Cu
#define NMB_REG_IRQ_ENABLE 0x020u
#define NMB_REG_BUDGET 0x024u
#define NMB_REG_PAUSE 0x028u
#define NMB_REG_WATCHDOG 0x02Cu
#define NMB_REG_FUSE_PROG 0x030u
#define NMB_REG_FUSE_SENSE 0x034u
#define NMB_REG_FUSE_RETRY 0x038u
#define NMB_REG_FAULT 0x03Cu
#define NMB_REG_WEIGHT(w) (0x100u + 4u * (uint32_t)(w))
#define NMB_REG_RESULT(m) (0x200u + 4u * (uint32_t)(m))
#define NMB_REG_UCODE(e) (0x400u + 4u * (uint32_t)(e))

#define NMB_UCODE_ENTRIES 32u
#define NMB_CMD_QUEUE_DEPTH 8u
#define NMB_RESULT_FIFO_DEPTH 32u

/* Reset values */
#define NMB_ID_VALUE 0x4E4D4231u
#define NMB_BUDGET_RESET 24u
#define NMB_PAUSE_RESET 2000000u
#define NMB_WATCHDOG_RESET 65535u
#define NMB_FUSE_PROG_RESET 2665u
#define NMB_FUSE_SENSE_RESET 54u
#define NMB_FUSE_RETRY_RESET 3u

/* BUILD */
#define NMB_BUILD_GROUPS_SHIFT 0
#define NMB_BUILD_GROUPS_MASK 0xFFu
#define NMB_BUILD_COLLARS_SHIFT 8
#define NMB_BUILD_COLLARS_MASK 0xFFu
#define NMB_BUILD_MAX_WIDTH_SHIFT 16
#define NMB_BUILD_MAX_WIDTH_MASK 0xFFu
#define NMB_BUILD_SPARE_ROWS_SHIFT 24
#define NMB_BUILD_SPARE_ROWS_MASK 0xFu
#define NMB_BUILD_SPARE_COLS_SHIFT 28
#define NMB_BUILD_SPARE_COLS_MASK 0xFu

/* Status word, in STATUS, the STATUS completion and the JTAG status register */
#define NMB_STATUS_CMD_LEVEL_SHIFT 28
#define NMB_STATUS_CMD_LEVEL_MASK 0xFu
#define NMB_STATUS_RES_LEVEL_SHIFT 22
#define NMB_STATUS_RES_LEVEL_MASK 0x3Fu
#define NMB_STATUS_BUSY_SHIFT 21
#define NMB_STATUS_BUSY_MASK 0x1u
#define NMB_STATUS_INFIELD_SHIFT 20
#define NMB_STATUS_INFIELD_MASK 0x1u
#define NMB_STATUS_REPAIR_READY_SHIFT 19
#define NMB_STATUS_REPAIR_READY_MASK 0x1u
#define NMB_STATUS_REPAIR_ERROR_SHIFT 18
#define NMB_STATUS_REPAIR_ERROR_MASK 0x1u
#define NMB_STATUS_FAULT_SHIFT 17
#define NMB_STATUS_FAULT_MASK 0x1u
#define NMB_STATUS_FAULT_CODE_SHIFT 13
#define NMB_STATUS_FAULT_CODE_MASK 0xFu
#define NMB_STATUS_JTAG_OVERFLOW_SHIFT 12
#define NMB_STATUS_JTAG_OVERFLOW_MASK 0x1u
#define NMB_STATUS_OPCODE_SHIFT 8
#define NMB_STATUS_OPCODE_MASK 0xFu
#define NMB_STATUS_UNREACHABLE_SHIFT 0
#define NMB_STATUS_UNREACHABLE_MASK 0xFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define NMB_IRQ_RESULT_AVAILABLE (1u << 0)
#define NMB_IRQ_COMPLETION (1u << 1)
#define NMB_IRQ_FAULT (1u << 2)
#define NMB_IRQ_JTAG_OVERFLOW (1u << 3)
#define NMB_IRQ_RESULT_FULL (1u << 4)
#define NMB_IRQ_STICKY (NMB_IRQ_COMPLETION | NMB_IRQ_JTAG_OVERFLOW)
#define NMB_IRQ_ALL 0x1Fu

/* Configuration registers */
#define NMB_BUDGET_MASK 0xFFu
#define NMB_PAUSE_MASK 0xFFFFFFu
#define NMB_WATCHDOG_MASK 0xFFFFFFu
#define NMB_FUSE_PROG_MASK 0xFFFFu
#define NMB_FUSE_SENSE_MASK 0xFFFFu
#define NMB_FUSE_RETRY_MASK 0xFu

#define NMB_FAULT_LATCHED (1u << 0)
#define NMB_FAULT_CODE_SHIFT 4
#define NMB_FAULT_CODE_MASK 0xFu

/* WEIGHT[w] holds memory 8w+j in bits 4j+3:4j */
#define NMB_WEIGHT_MASK 0xFu
#define NMB_WEIGHT_WORD(m) ((uint32_t)(m) / 8u)
#define NMB_WEIGHT_SHIFT(m) (4u * ((uint32_t)(m) % 8u))

/* RESULT[m] */
#define NMB_RESULT_OUTCOME_SHIFT 0
#define NMB_RESULT_OUTCOME_MASK 0xFu
#define NMB_RESULT_OVERFLOW_SHIFT 4
#define NMB_RESULT_OVERFLOW_MASK 0x1u
#define NMB_RESULT_FAILS_SHIFT 16
#define NMB_RESULT_FAILS_MASK 0xFFFFu

/* Memory outcomes */
#define NMB_OUTCOME_NONE 0x0u
#define NMB_OUTCOME_PASS 0x1u
#define NMB_OUTCOME_FAIL 0x2u
#define NMB_OUTCOME_NOT_TESTED 0x3u
#define NMB_OUTCOME_OVER_BUDGET 0x4u
#define NMB_OUTCOME_ABORTED 0x5u

/* UCODE[e]: one March element in bits 17:0, bit 31 set by any write */
#define NMB_UCODE_WRITTEN (1u << 31)
#define NMB_UCODE_LAST_SHIFT 17
#define NMB_UCODE_LAST_MASK 0x1u
#define NMB_UCODE_PAUSE_SHIFT 16
#define NMB_UCODE_PAUSE_MASK 0x1u
#define NMB_UCODE_ORDER_SHIFT 14
#define NMB_UCODE_ORDER_MASK 0x3u
#define NMB_UCODE_COL_FAST_SHIFT 13
#define NMB_UCODE_COL_FAST_MASK 0x1u
#define NMB_UCODE_COMPLEMENT_SHIFT 12
#define NMB_UCODE_COMPLEMENT_MASK 0x1u
#define NMB_UCODE_PATTERN_SHIFT 10
#define NMB_UCODE_PATTERN_MASK 0x3u
#define NMB_UCODE_OP_COUNT_SHIFT 8
#define NMB_UCODE_OP_COUNT_MASK 0x3u
#define NMB_UCODE_OPS_SHIFT 0
#define NMB_UCODE_OPS_MASK 0xFFu

#define NMB_ORDER_UP 0u
#define NMB_ORDER_DOWN 1u
#define NMB_ORDER_EITHER 2u

#define NMB_PATTERN_SOLID 0u
#define NMB_PATTERN_CHECKER 1u
#define NMB_PATTERN_ROW_STRIPE 2u
#define NMB_PATTERN_COL_STRIPE 3u

/* Operation j of an element, j from 0 */
#define NMB_UCODE_READ(j, polarity) ((uint32_t)((polarity) & 1u) << (2u * (j)))
#define NMB_UCODE_WRITE(j, polarity) \
  (((uint32_t)2u | ((polarity) & 1u)) << (2u * (j)))

/* Opcodes */
#define NMB_OP_RUN 0x1u
#define NMB_OP_DIAG 0x2u
#define NMB_OP_ANALYZE 0x3u
#define NMB_OP_REPAIR_SOFT 0x4u
#define NMB_OP_FUSE_PROGRAM 0x5u
#define NMB_OP_FUSE_LOAD 0x6u
#define NMB_OP_INFIELD 0x7u
#define NMB_OP_STATUS 0x8u
#define NMB_OP_ABORT 0x9u
#define NMB_OP_CONFIG 0xAu

#define NMB_ALG_MARCH_C 0u
#define NMB_ALG_MARCH_9N 1u
#define NMB_ALG_TRANSPARENT 2u
#define NMB_ALG_USER 3u

/* Command word fields */
#define NMB_CMD_OP_SHIFT 60
#define NMB_CMD_OP_MASK 0xFu
#define NMB_CMD_BY_MEM_SHIFT 59
#define NMB_CMD_BY_MEM_MASK 0x1u
#define NMB_CMD_ALG_SHIFT 57
#define NMB_CMD_ALG_MASK 0x3u
#define NMB_CMD_START_SHIFT 52
#define NMB_CMD_START_MASK 0x1Fu
#define NMB_CMD_BG_ALL_SHIFT 51
#define NMB_CMD_BG_ALL_MASK 0x1u
#define NMB_CMD_BG_SHIFT 42
#define NMB_CMD_BG_MASK 0x1FFu
#define NMB_CMD_WINDOW_SHIFT 42
#define NMB_CMD_WINDOW_MASK 0x3FFu
#define NMB_CMD_GROUPS_SHIFT 34
#define NMB_CMD_GROUPS_MASK 0xFFu
#define NMB_CMD_MEM_SHIFT 34
#define NMB_CMD_MEM_MASK 0x7Fu
#define NMB_CMD_BUDGET_SHIFT 26
#define NMB_CMD_BUDGET_MASK 0xFFu
#define NMB_CMD_PAUSE_SHIFT 2
#define NMB_CMD_PAUSE_MASK 0xFFFFFFu
#define NMB_CMD_PERIOD_SHIFT 2
#define NMB_CMD_PERIOD_MASK 0xFFFFFFu
#define NMB_CMD_REG_SHIFT 48
#define NMB_CMD_REG_MASK 0xFFFu
#define NMB_CMD_DATA_SHIFT 0
#define NMB_CMD_DATA_MASK 0xFFFFFFFFu

#define NMB_GROUPS_ALL 0xFFu

/* Command words */
#define NMB_CMD(op) NMB_FIELD_PUT64(NMB_CMD_OP, op)
#define NMB_CMD_RUN_GROUPS(groups, alg, bg_mask, budget, pause)   \
  (NMB_CMD(NMB_OP_RUN) | NMB_FIELD_PUT64(NMB_CMD_ALG, alg) |      \
   NMB_FIELD_PUT64(NMB_CMD_BG, bg_mask) |                         \
   NMB_FIELD_PUT64(NMB_CMD_GROUPS, groups) |                      \
   NMB_FIELD_PUT64(NMB_CMD_BUDGET, budget) |                      \
   NMB_FIELD_PUT64(NMB_CMD_PAUSE, pause))
#define NMB_CMD_RUN_MEM(mem, alg, bg_mask, budget, pause)           \
  (NMB_CMD(NMB_OP_RUN) | NMB_FIELD_PUT64(NMB_CMD_BY_MEM, 1u) |      \
   NMB_FIELD_PUT64(NMB_CMD_ALG, alg) |                              \
   NMB_FIELD_PUT64(NMB_CMD_BG, bg_mask) |                           \
   NMB_FIELD_PUT64(NMB_CMD_MEM, mem) |                              \
   NMB_FIELD_PUT64(NMB_CMD_BUDGET, budget) |                        \
   NMB_FIELD_PUT64(NMB_CMD_PAUSE, pause))
#define NMB_CMD_RUN_BG_ALL NMB_FIELD_PUT64(NMB_CMD_BG_ALL, 1u)
#define NMB_CMD_USER_START(entry) \
  (NMB_FIELD_PUT64(NMB_CMD_ALG, NMB_ALG_USER) | NMB_FIELD_PUT64(NMB_CMD_START, entry))
#define NMB_CMD_DIAG(mem) (NMB_CMD(NMB_OP_DIAG) | NMB_FIELD_PUT64(NMB_CMD_MEM, mem))
#define NMB_CMD_ANALYZE(groups) \
  (NMB_CMD(NMB_OP_ANALYZE) | NMB_FIELD_PUT64(NMB_CMD_GROUPS, groups))
#define NMB_CMD_REPAIR_SOFT NMB_CMD(NMB_OP_REPAIR_SOFT)
#define NMB_CMD_FUSE_PROGRAM NMB_CMD(NMB_OP_FUSE_PROGRAM)
#define NMB_CMD_FUSE_LOAD NMB_CMD(NMB_OP_FUSE_LOAD)
#define NMB_CMD_INFIELD(groups, alg, window, period)                  \
  (NMB_CMD(NMB_OP_INFIELD) | NMB_FIELD_PUT64(NMB_CMD_ALG, alg) |      \
   NMB_FIELD_PUT64(NMB_CMD_WINDOW, window) |                          \
   NMB_FIELD_PUT64(NMB_CMD_GROUPS, groups) |                          \
   NMB_FIELD_PUT64(NMB_CMD_PERIOD, period))
#define NMB_CMD_STATUS NMB_CMD(NMB_OP_STATUS)
#define NMB_CMD_ABORT NMB_CMD(NMB_OP_ABORT)
#define NMB_CMD_CONFIG(reg, data)                                   \
  (NMB_CMD(NMB_OP_CONFIG) | NMB_FIELD_PUT64(NMB_CMD_REG, reg) |     \
   NMB_FIELD_PUT64(NMB_CMD_DATA, data))

/* Result codes */
#define NMB_RC_OK 0x0u
#define NMB_RC_FAIL 0x1u
#define NMB_RC_INVALID 0x2u
#define NMB_RC_BUSY 0x3u
#define NMB_RC_OVER_BUDGET 0x4u
#define NMB_RC_NOT_TESTED 0x5u
#define NMB_RC_ABORTED 0x6u
#define NMB_RC_NOT_AVAILABLE 0x7u
#define NMB_RC_FUSE_ERROR 0x8u

/* Record kinds */
#define NMB_REC_EMPTY 0x0u
#define NMB_REC_COMPLETION 0x1u
#define NMB_REC_DIAG_ENTRY 0x2u
#define NMB_REC_DIAG_MAP 0x3u
#define NMB_REC_VERDICT 0x4u
#define NMB_REC_EVENT 0x5u

/* Record fields, on the 64-bit record {RES_HI, RES_LO} */
#define NMB_REC_KIND_SHIFT 60
#define NMB_REC_KIND_MASK 0xFu

#define NMB_DONE_OPCODE_SHIFT 56
#define NMB_DONE_OPCODE_MASK 0xFu
#define NMB_DONE_CODE_SHIFT 52
#define NMB_DONE_CODE_MASK 0xFu
#define NMB_DONE_PAYLOAD_SHIFT 0
#define NMB_DONE_PAYLOAD_MASK 0xFFFFFFFFFFFFFull

#define NMB_RUN_TESTED_SHIFT 44
#define NMB_RUN_TESTED_MASK 0xFFu
#define NMB_RUN_FAILED_SHIFT 36
#define NMB_RUN_FAILED_MASK 0xFFu
#define NMB_RUN_NOT_TESTED_SHIFT 28
#define NMB_RUN_NOT_TESTED_MASK 0xFFu

#define NMB_DIAG_ENTRIES_SHIFT 44
#define NMB_DIAG_ENTRIES_MASK 0xFFu
#define NMB_DIAG_OVERFLOW_SHIFT 43
#define NMB_DIAG_OVERFLOW_MASK 0x1u
#define NMB_DIAG_FAILS_SHIFT 27
#define NMB_DIAG_FAILS_MASK 0xFFFFu
#define NMB_DIAG_OUTCOME_SHIFT 23
#define NMB_DIAG_OUTCOME_MASK 0xFu

#define NMB_DONE_STATUS_SHIFT 20
#define NMB_DONE_STATUS_MASK 0xFFFFFFFFu

#define NMB_ENTRY_MEM_SHIFT 53
#define NMB_ENTRY_MEM_MASK 0x7Fu
#define NMB_ENTRY_BANK_SHIFT 51
#define NMB_ENTRY_BANK_MASK 0x3u
#define NMB_ENTRY_ROW_SHIFT 39
#define NMB_ENTRY_ROW_MASK 0xFFFu
#define NMB_ENTRY_COLUMN_SHIFT 35
#define NMB_ENTRY_COLUMN_MASK 0xFu
#define NMB_ENTRY_ELEMENT_SHIFT 30
#define NMB_ENTRY_ELEMENT_MASK 0x1Fu
#define NMB_ENTRY_BG_SHIFT 26
#define NMB_ENTRY_BG_MASK 0xFu
#define NMB_ENTRY_COUNT_SHIFT 18
#define NMB_ENTRY_COUNT_MASK 0xFFu
#define NMB_ENTRY_INDEX_SHIFT 12
#define NMB_ENTRY_INDEX_MASK 0x3Fu

#define NMB_MAP_MEM_SHIFT 53
#define NMB_MAP_MEM_MASK 0x7Fu
#define NMB_MAP_CHUNK_SHIFT 51
#define NMB_MAP_CHUNK_MASK 0x3u
#define NMB_MAP_BITS_SHIFT 0
#define NMB_MAP_BITS_MASK 0xFFFFFFFFFFFFull
#define NMB_MAP_CHUNK_BITS 48u

/* Fault codes */
#define NMB_FAULT_NONE 0x0u
#define NMB_FAULT_LOCKSTEP_ENGINE 0x1u
#define NMB_FAULT_LOCKSTEP_SCHEDULER 0x2u
#define NMB_FAULT_CHECK_MISSED 0x3u
#define NMB_FAULT_WATCHDOG 0x4u
#define NMB_FAULT_MEMORY 0x5u

/* JTAG instructions and the CMD capture bits */
#define NMB_JTAG_IR_BITS 4u
#define NMB_JTAG_IDCODE 0x1u
#define NMB_JTAG_CMD 0x8u
#define NMB_JTAG_RESULT 0x9u
#define NMB_JTAG_STATUS 0xAu
#define NMB_JTAG_BYPASS 0xFu
#define NMB_JTAG_IDCODE_VALUE 0x14E4D001u
#define NMB_JTAG_CMD_ACCEPTED (1u << 0)
#define NMB_JTAG_CMD_OVERFLOW (1u << 1)
#define NMB_JTAG_CMD_PENDING (1u << 2)

#endif
