#ifndef TMB_REGS_H
#define TMB_REGS_H

#include <stdint.h>

/* PACKET FORMAT */
#define TMB_SYNC_WORD 0x7E4DB15Au
#define TMB_DEST_ROOT 31u
#define TMB_MAX_CMD_PAYLOAD 32u
#define TMB_MAX_SCAN_PAYLOAD 256u
#define TMB_MAX_RSP_PAYLOAD 64u
#define TMB_MAX_PACKET_WORDS 260u
#define TMB_RESPONSE_BIT 0x80u

/* Route word */
#define TMB_ROUTE_BROADCAST_SHIFT 31
#define TMB_ROUTE_DEST_SHIFT 26
#define TMB_ROUTE_DEST_MASK 0x1Fu
#define TMB_ROUTE_NODE_MASK_SHIFT 10
#define TMB_ROUTE_NODE_MASK_MASK 0xFFFFu
#define TMB_ROUTE_SLOT_MASK_SHIFT 6
#define TMB_ROUTE_SLOT_MASK_MASK 0xFu

static inline uint32_t tmb_route_unicast(uint32_t dest, uint32_t slot_mask)
{
  return ((dest & TMB_ROUTE_DEST_MASK) << TMB_ROUTE_DEST_SHIFT) |
         ((slot_mask & TMB_ROUTE_SLOT_MASK_MASK) << TMB_ROUTE_SLOT_MASK_SHIFT);
}

static inline uint32_t tmb_route_multicast(uint32_t node_mask, uint32_t slot_mask)
{
  return (1u << TMB_ROUTE_BROADCAST_SHIFT) |
         ((node_mask & TMB_ROUTE_NODE_MASK_MASK) << TMB_ROUTE_NODE_MASK_SHIFT) |
         ((slot_mask & TMB_ROUTE_SLOT_MASK_MASK) << TMB_ROUTE_SLOT_MASK_SHIFT);
}

/* Command word */
#define TMB_CMD_OPCODE_SHIFT 24
#define TMB_CMD_LENGTH_SHIFT 15
#define TMB_CMD_LENGTH_MASK 0x1FFu
#define TMB_CMD_SEQ_SHIFT 7
#define TMB_CMD_SEQ_MASK 0xFFu
#define TMB_CMD_STATUS_MASK 0xFu

static inline uint32_t tmb_command(uint32_t opcode, uint32_t length, uint32_t seq)
{
  return ((opcode & 0xFFu) << TMB_CMD_OPCODE_SHIFT) |
         ((length & TMB_CMD_LENGTH_MASK) << TMB_CMD_LENGTH_SHIFT) |
         ((seq & TMB_CMD_SEQ_MASK) << TMB_CMD_SEQ_SHIFT);
}

/* Node response flag word and merged response word 0 */
#define TMB_FLAGS_ACTED_MASK 0xFu
#define TMB_FLAGS_REFUSED_SHIFT 4
#define TMB_FLAGS_REFUSED_MASK 0xFu
#define TMB_MERGED_RESPONDERS_MASK 0xFFFFu
#define TMB_MERGED_ERRORS_SHIFT 16
#define TMB_MERGED_WORDS 3u

/* OPCODES */
enum tmb_opcode {
  TMB_OP_NOP = 0x01,
  TMB_OP_ECHO = 0x02,
  TMB_OP_CONFIG_ALG = 0x10,
  TMB_OP_START = 0x11,
  TMB_OP_STOP = 0x12,
  TMB_OP_RESUME = 0x13,
  TMB_OP_SET_BP = 0x14,
  TMB_OP_CLEAR_BP = 0x15,
  TMB_OP_READ_STATUS = 0x16,
  TMB_OP_READ_FAIL = 0x17,
  TMB_OP_CLEAR_STATUS = 0x18,
  TMB_OP_RUN_RA = 0x20,
  TMB_OP_READ_RA = 0x21,
  TMB_OP_APPLY_RA = 0x22,
  TMB_OP_READ_REPAIR = 0x23,
  TMB_OP_WRITE_REPAIR = 0x24,
  TMB_OP_SET_ECC = 0x28,
  TMB_OP_CLEAR_ECC = 0x29,
  TMB_OP_READ_ECC = 0x2A,
  TMB_OP_SCAN_CONFIG = 0x30,
  TMB_OP_SCAN_DATA = 0x31,
  TMB_OP_SCAN_READ = 0x32,
  TMB_OP_ROOT_STATUS = 0x40,
  TMB_OP_READ_COUNTERS = 0x41,
  TMB_OP_SET_IDLE = 0x42,
  TMB_OP_SET_BUDGET = 0x43,
  TMB_OP_SET_RANKS = 0x44,
  TMB_OP_READ_POWER = 0x45,
  TMB_OP_SCAN_CAPTURE = 0x48,
  TMB_OP_CHAIN_LOAD = 0x50,
  TMB_OP_CHAIN_CAPTURE = 0x51,
  TMB_OP_FUSE_PROGRAM = 0x52,
  TMB_OP_FUSE_VERIFY = 0x53,
  TMB_OP_FUSE_BOOT = 0x54,
  TMB_OP_FUSE_READ = 0x55
};

/* STATUS CODES */
enum tmb_status {
  TMB_ST_OK = 0,
  TMB_ST_DUPLICATE = 1,
  TMB_ST_CRC_ERROR = 2,
  TMB_ST_HEADER_ERROR = 3,
  TMB_ST_SEQ_ERROR = 4,
  TMB_ST_ADDR_ERROR = 5,
  TMB_ST_TIMEOUT = 6,
  TMB_ST_STATE_ERROR = 7,
  TMB_ST_PARAM_ERROR = 8,
  TMB_ST_BUDGET_ERROR = 9,
  TMB_ST_NOT_SUPPORTED = 10,
  TMB_ST_NODE_ERROR = 11,
  TMB_ST_FUSE_ERROR = 12,
  TMB_ST_CHAIN_ERROR = 13
};

/* ARRAY STATES */
enum tmb_array_state {
  TMB_ARRAY_IDLE = 0,
  TMB_ARRAY_WAITING = 1,
  TMB_ARRAY_RUNNING = 2,
  TMB_ARRAY_STOPPING = 3,
  TMB_ARRAY_STOPPED = 4,
  TMB_ARRAY_DONE = 5
};

enum tmb_stop_cause {
  TMB_STOP_NONE = 0,
  TMB_STOP_FAIL = 1,
  TMB_STOP_BREAKPOINT0 = 2,
  TMB_STOP_BREAKPOINT1 = 3,
  TMB_STOP_COMMAND = 4
};

/* MARCH MICROCODE */
#define TMB_MAX_ELEMENTS 16u
#define TMB_MAX_OPS 8u
#define TMB_ALG_COUNT_MASK 0x1Fu
#define TMB_ALG_STRIDE_SHIFT 12
#define TMB_ALG_STRIDE_MASK 0xFu
#define TMB_ELEMENT_PAUSE (1u << 31)
#define TMB_ELEMENT_ORDER_SHIFT 29
#define TMB_ELEMENT_LAST_OP_SHIFT 26
#define TMB_ELEMENT_OPS_SHIFT 2
#define TMB_PAUSE_MASK 0xFFFFFFu

enum tmb_order { TMB_ORDER_UP = 0, TMB_ORDER_DOWN = 1, TMB_ORDER_COMPLEMENT = 2, TMB_ORDER_STRIDE = 3 };
enum tmb_op_kind { TMB_KIND_READ = 0, TMB_KIND_WRITE = 1, TMB_KIND_RDW = 2 };

static inline uint32_t tmb_march_op(uint32_t kind, uint32_t polarity)
{
  return ((kind & 3u) << 1) | (polarity & 1u);
}

static inline uint32_t tmb_march_element(uint32_t order, uint32_t op_count, const uint32_t *ops)
{
  uint32_t word = ((order & 3u) << TMB_ELEMENT_ORDER_SHIFT) |
                  (((op_count - 1u) & 7u) << TMB_ELEMENT_LAST_OP_SHIFT);
  for (uint32_t index = 0; index < op_count && index < TMB_MAX_OPS; index++) {
    word |= (ops[index] & 7u) << (TMB_ELEMENT_OPS_SHIFT + 3u * index);
  }
  return word;
}

/* START flags */
#define TMB_START_DIAGNOSIS (1u << 0)
#define TMB_START_RAW_VIEW (1u << 1)
#define TMB_START_STOP_ON_FAIL (1u << 2)
#define TMB_START_BACKGROUND_SHIFT 3
#define TMB_START_BACKGROUND_MASK 0x7u
#define TMB_START_ECC_VIEW (1u << 6)

enum tmb_background {
  TMB_BG_SOLID = 0,
  TMB_BG_CHECKERBOARD = 1,
  TMB_BG_ROW_STRIPE = 2,
  TMB_BG_COLUMN_STRIPE = 3,
  TMB_BG_WORD = 4
};

/* Breakpoint control word */
#define TMB_BP_INDEX (1u << 0)
#define TMB_BP_VECTOR_FORM (1u << 4)
#define TMB_BP_DATA_COMPARE (1u << 5)
#define TMB_BP_SLOT_SHIFT 6
#define TMB_BP_SLOT_MASK 0x3u
#define TMB_BP_ROW_MASK 0xFFFu /* row form, words 1 and 2 */
#define TMB_BP_VREG_MASK 0x1Fu /* vector form, word 1 */
#define TMB_BP_ELEMENT_SHIFT 16
#define TMB_BP_ELEMENT_MASK 0x3Fu
#define TMB_BP_WORDS_ROW 3u
#define TMB_BP_WORDS_DATA 13u
#define TMB_CLEAR_BP_MASK 0x3u

/* READ_STATUS */
#define TMB_READ_STATUS_SLOT_WORDS 5u
#define TMB_NODE_NUMBER_MASK 0xFFu
#define TMB_NODE_CONFIGURED (1u << 8)
#define TMB_NODE_ECC_ALARM (1u << 9)
#define TMB_NODE_ECC_UNCORRECTABLE (1u << 10)
#define TMB_NODE_BUDGET_SHIFT 16
#define TMB_SLOT_STATE_MASK 7u
#define TMB_SLOT_FAILED (1u << 3)
#define TMB_SLOT_DIAGNOSIS (1u << 4)
#define TMB_SLOT_RAW_VIEW (1u << 5)
#define TMB_SLOT_STOP_ON_FAIL (1u << 6)
#define TMB_SLOT_ECC_VIEW (1u << 7)
#define TMB_SLOT_STOP_CAUSE_SHIFT 8
#define TMB_SLOT_STOP_CAUSE_MASK 7u
#define TMB_SLOT_OCCUPANCY_SHIFT 12
#define TMB_SLOT_OCCUPANCY_MASK 0xFu
#define TMB_SLOT_STOP_ELEMENT_SHIFT 16
#define TMB_SLOT_STOP_ELEMENT_MASK 0xFu
#define TMB_SLOT_STOP_OP_SHIFT 20
#define TMB_SLOT_STOP_OP_MASK 7u
#define TMB_SLOT_STOP_ROW_MASK 0xFFFu /* word 2 + 5s */
#define TMB_SLOT_DROPPED_SHIFT 16 /* word 2 + 5s */
#define TMB_SLOT_FAIL_READS_MASK 0xFFFFu /* word 3 + 5s */
#define TMB_SLOT_FAIL_ROWS_SHIFT 16 /* word 3 + 5s */
#define TMB_SLOT_FAIL_COLUMNS_MASK 0xFFFFu /* word 4 + 5s */
#define TMB_SLOT_COUNTER_MASK 0xFFFFu

/* FAIL RECORDS */
#define TMB_FAIL_FIFO_DEPTH 8u
#define TMB_RECORD_WORDS 7u
#define TMB_RECORD_SLOT_SHIFT 30
#define TMB_RECORD_SLOT_MASK 3u
#define TMB_RECORD_ELEMENT_SHIFT 26
#define TMB_RECORD_ELEMENT_MASK 0xFu
#define TMB_RECORD_OP_SHIFT 23
#define TMB_RECORD_OP_MASK 7u
#define TMB_RECORD_SPARE (1u << 22)
#define TMB_RECORD_REGISTER_FILE (1u << 21)
#define TMB_RECORD_ROW_MASK 0xFFFu
#define TMB_RECORD_VREG_SHIFT 8 /* word 1 */
#define TMB_RECORD_VREG_MASK 0xFFu
#define TMB_RECORD_VECTOR_ELEMENT_MASK 0xFFu
#define TMB_RECORD_SYNDROME_WORD 2u
#define TMB_RECORD_ECC_RESULT0_SHIFT 12 /* ECC view, word 0 */
#define TMB_RECORD_ECC_RESULT1_SHIFT 14
#define TMB_RECORD_ECC_RESULT_MASK 3u
#define TMB_RECORD_ECC_SYNDROME_WORD 6u /* code word k in bits 8k+7:8k */
#define TMB_RECORD_ECC_SYNDROME_MASK 0xFFu

/* READ_FAIL payload and response word 0 */
#define TMB_FAIL_ACK_MASK 0xFu
#define TMB_FAIL_MAX_SHIFT 4
#define TMB_FAIL_MAX_MASK 0xFu /* 0 asks for 8 */
#define TMB_FAIL_COUNT_MASK 0xFu
#define TMB_FAIL_LEFT_SHIFT 4
#define TMB_FAIL_LEFT_MASK 0xFu
#define TMB_FAIL_DROPPED_SHIFT 8
#define TMB_FAIL_DROPPED_MASK 0xFFFFu

/* ECC */
#define TMB_ECC_DATA_BITS 64u
#define TMB_ECC_CHECK_BITS 8u
#define TMB_ECC_CODE_BITS 72u
enum tmb_ecc_result { TMB_ECC_NONE = 0, TMB_ECC_CORRECTED = 1, TMB_ECC_UNCORRECTABLE = 2 };
enum tmb_inject_mode { TMB_INJECT_OFF = 0, TMB_INJECT_ONCE = 1, TMB_INJECT_ALWAYS = 2 };
#define TMB_ECC_LOG_FUNCTIONAL (1u << 0) /* SET_ECC word 0 */
#define TMB_ECC_THRESHOLD_SHIFT 16
#define TMB_ECC_THRESHOLD_MASK 0xFFFFu
#define TMB_INJECT_COLUMN0_SHIFT 0 /* SET_ECC word 1, READ_ECC word 3 */
#define TMB_INJECT_VALID0 (1u << 8)
#define TMB_INJECT_COLUMN1_SHIFT 16
#define TMB_INJECT_VALID1 (1u << 24)
#define TMB_INJECT_COLUMN_MASK 0xFFu
#define TMB_INJECT_MODE_SHIFT 26
#define TMB_INJECT_MODE_MASK 3u
#define TMB_INJECT_FUNCTIONAL (1u << 28)
#define TMB_INJECT_TEST (1u << 29)
#define TMB_ECC_ACK_MASK 0xFFFFu /* READ_ECC payload word 0 */
#define TMB_ECC_ACK_VALID (1u << 16)
#define TMB_ECC_MAX_SHIFT 20
#define TMB_ECC_MAX_MASK 0xFu /* 0 asks for 8 */
#define TMB_ECC_LOG_DEPTH 8u
#define TMB_ECC_HEAD_WORDS 6u /* READ_ECC response words ahead of the entries */
#define TMB_ECC_ENTRY_WORDS 2u
#define TMB_ECC_COUNT_MASK 0xFu /* response word 0: returned, then left at bit 4 */
#define TMB_ECC_LEFT_SHIFT 4
#define TMB_ECC_RESPONSE_LOGGING (1u << 8)
#define TMB_ECC_COUNTER_MASK 0xFFFFu /* word 1: corrected, uncorrectable at bit 16 */
#define TMB_ECC_UNCORRECTABLE_SHIFT 16
#define TMB_ECC_NEXT_NUMBER_SHIFT 16 /* word 2, not logged in bits 15:0 */
#define TMB_ECC_FIRST_VALID (1u << 0) /* word 4 */
#define TMB_ECC_ENTRY_NUMBER_MASK 0xFFFFu /* entry word 0 */
#define TMB_ECC_ENTRY_SLOT_SHIFT 16
#define TMB_ECC_ENTRY_SLOT_MASK 3u
#define TMB_ECC_ENTRY_SPARE (1u << 18)
#define TMB_ECC_ENTRY_TEST (1u << 19)
#define TMB_ECC_ENTRY_ROW_SHIFT 20
#define TMB_ECC_ENTRY_ROW_MASK 0xFFFu
#define TMB_ECC_ENTRY_CODE1_SHIFT 16 /* entry word 1: syndrome in 7:0, result in 9:8 of each */
#define TMB_ECC_ENTRY_SYNDROME_MASK 0xFFu
#define TMB_ECC_ENTRY_RESULT_SHIFT 8
#define TMB_ECC_ENTRY_RESULT_MASK 3u

/* REPAIR WORDS */
#define TMB_REPAIR_ROW1_VALID (1u << 28)
#define TMB_REPAIR_ROW1_SHIFT 16
#define TMB_REPAIR_ROW0_VALID (1u << 12)
#define TMB_REPAIR_ROW_MASK 0xFFFu
#define TMB_REPAIR_COL1_VALID (1u << 17)
#define TMB_REPAIR_COL1_SHIFT 9
#define TMB_REPAIR_COL0_VALID (1u << 8)
#define TMB_REPAIR_COL_MASK 0xFFu
#define TMB_REPAIR_BITS 44u

/* READ_RA word 0 */
enum tmb_ra_result { TMB_RA_NOT_RUN = 0, TMB_RA_NO_FAILS = 1, TMB_RA_REPAIRED = 2, TMB_RA_UNREPAIRABLE = 3 };
#define TMB_RA_RESULT_MASK 3u
#define TMB_RA_ROWS_SHIFT 4
#define TMB_RA_COLUMNS_SHIFT 8
#define TMB_RA_SPARES_MASK 3u

/* SCAN_CONFIG word 0 and SCAN_READ */
#define TMB_SCAN_LENGTH_MASK 0xFFFFu
#define TMB_SCAN_PULSES_SHIFT 16
#define TMB_SCAN_PULSES_MASK 0xFu
#define TMB_SCAN_COMPARE (1u << 20)
#define TMB_SCAN_MISR_TAPS 0x00400007u
#define TMB_SCAN_COMPARE_MASK_MASK 0xFFu /* word 1 */
#define TMB_SCAN_COMPARE_FAILED (1u << 31)
#define TMB_SCAN_COUNT_MASK 0xFFFFu

/* POWER */
#define TMB_BUDGET_MASK 0xFFFFu /* SET_BUDGET word 0 */
#define TMB_RANK_BITS 8u /* SET_RANKS, array 4i+j in bits 8j+7:8j of word i */
#define TMB_RANK_MASK 0xFFu
#define TMB_RANKS_PER_WORD 4u

/* IDLE LIMIT (SET_IDLE word) */
#define TMB_IDLE_LIMIT_MASK 0xFFFFFu
#define TMB_IDLE_COMMAND_ENABLE (1u << 30)
#define TMB_IDLE_SCAN_ENABLE (1u << 31)
#define TMB_IDLE_LIMIT_RESET 1024u

/* READ_COUNTERS, per port in this order, then stale drops of each port */
enum tmb_counter {
  TMB_COUNTER_ACCEPTED = 0,
  TMB_COUNTER_HUNT_DISCARDS = 1,
  TMB_COUNTER_CRC_ERRORS = 2,
  TMB_COUNTER_HEADER_ERRORS = 3,
  TMB_COUNTER_SEQ_ERRORS = 4,
  TMB_COUNTER_DUPLICATES = 5,
  TMB_COUNTER_ADDR_ERRORS = 6,
  TMB_COUNTER_TIMEOUTS = 7,
  TMB_COUNTER_RESET_DROPS = 8
};
#define TMB_COUNTERS_PER_PORT 9u
#define TMB_COUNTER_STALE_DROPS_WORD 18u /* parallel port, then the TAP port */
#define TMB_COUNTER_WORDS 20u

/* ROOT_STATUS */
#define TMB_ROOT_BOOT_DONE (1u << 0) /* word 0 */
#define TMB_ROOT_BOOT_ERROR (1u << 1)
#define TMB_ROOT_NODES_MASK 0xFFu /* word 1 */
#define TMB_ROOT_ARRAYS_SHIFT 8
#define TMB_ROOT_CHAINS_SHIFT 16
#define TMB_ROOT_MERGE_ENTRIES_MASK 0xFu /* word 3 */
#define TMB_MERGE_TABLE_ENTRIES 8u

/* FUSES */
#define TMB_FUSE_SIGNATURE_MAGIC 0xA5u
#define TMB_FUSE_COPY_WORDS 32u
#define TMB_FUSE_OP_READ 1u
#define TMB_FUSE_OP_PROGRAM 2u
#define TMB_FUSE_MAGIC_SHIFT 24
#define TMB_FUSE_ENTRY_ARRAY_SHIFT 26
#define TMB_FUSE_ENTRY_ROW1_SHIFT 13
#define TMB_FUSE_ENTRY_ROW_BITS 13u /* valid and 12-bit row */
#define TMB_FUSE_ENTRY_COL1_SHIFT 9 /* second entry word */
#define TMB_FUSE_ENTRY_COL_BITS 9u /* valid and 8-bit column */
#define TMB_FUSE_COUNT_MASK 0xFFu
#define TMB_FUSE_MAX_ENTRIES 15u
#define TMB_FUSE_WORDS 64u
#define TMB_FUSE_ADDRESS_MASK 0x3Fu
#define TMB_FUSE_CHECK_MASK 0x7Fu /* FUSE_READ word 1 */
#define TMB_FUSE_SIGNATURE_WORDS_MASK 0xFFu /* FUSE_PROGRAM, FUSE_VERIFY, FUSE_BOOT word 0 */
#define TMB_FUSE_CORRECTED_SHIFT 8
#define TMB_FUSE_COPY_B_SHIFT 16
#define TMB_FUSE_RESULT_MASK 0xFFu

/* TAP */
#define TMB_IR_BITS 4u
#define TMB_IR_CAPTURE 0x5u
#define TMB_IR_EXTEST 0x0u /* selects BYPASS, there is no boundary register */
#define TMB_IR_IDCODE 0x2u
#define TMB_IR_PACKET 0x8u
#define TMB_IR_STATUS 0x9u
#define TMB_IR_BYPASS 0xFu
#define TMB_IDCODE_DEFAULT 0x07B51001u
#define TMB_PACKET_DR_BITS 34u
#define TMB_PACKET_IN_READY (1u << 0)
#define TMB_PACKET_VALID (1u << 1)
#define TMB_PACKET_WORD_SHIFT 2
#define TMB_STATUS_BOOT_DONE (1u << 0)
#define TMB_STATUS_BOOT_ERROR (1u << 1)
#define TMB_STATUS_PACKET_READY (1u << 2)
#define TMB_STATUS_RUNNING (1u << 3)
#define TMB_STATUS_FAILED (1u << 4)
#define TMB_STATUS_DONE (1u << 5)
#define TMB_STATUS_ECC_ALARM (1u << 6)
#define TMB_STATUS_ECC_UNCORRECTABLE (1u << 7)
#define TMB_STATUS_ERRORS_SHIFT 8
#define TMB_STATUS_RESPONSE_WORDS_SHIFT 16
#define TMB_STATUS_COUNT_MASK 0xFFu

#endif
