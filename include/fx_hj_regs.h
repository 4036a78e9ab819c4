/* Hash-join engine register map and memory formats */
#ifndef FX_HJ_REGS_H
#define FX_HJ_REGS_H

#include <stdint.h>

#define FX_HJ_ID_VALUE 0x484A0001u

/* Registers */
#define FX_HJ_REG_ID         0x00u
#define FX_HJ_REG_CTRL       0x04u
#define FX_HJ_REG_STATUS     0x08u
#define FX_HJ_REG_INT_STATUS 0x0Cu
#define FX_HJ_REG_INT_ENABLE 0x10u
#define FX_HJ_REG_JOBS_DONE  0x14u
#define FX_HJ_REG_SQ_BASE_LO 0x20u
#define FX_HJ_REG_SQ_BASE_HI 0x24u
#define FX_HJ_REG_SQ_SIZE    0x28u
#define FX_HJ_REG_SQ_TAIL    0x2Cu
#define FX_HJ_REG_SQ_HEAD    0x30u
#define FX_HJ_REG_CQ_BASE_LO 0x40u
#define FX_HJ_REG_CQ_BASE_HI 0x44u
#define FX_HJ_REG_CQ_SIZE    0x48u
#define FX_HJ_REG_CQ_HEAD    0x4Cu
#define FX_HJ_REG_CQ_TAIL    0x50u

/* CTRL */
#define FX_HJ_CTRL_ENABLE (1u << 0)

/* STATUS */
#define FX_HJ_STATUS_BUSY           (1u << 0)
#define FX_HJ_STATUS_FETCH_ERROR    (1u << 1)
#define FX_HJ_STATUS_CPL_ERROR      (1u << 2)
#define FX_HJ_STATUS_TABLE_VALID    (1u << 3)
#define FX_HJ_STATUS_ENABLE_REFUSED (1u << 4)

/* INT_STATUS and INT_ENABLE */
#define FX_HJ_INT_COMPLETION (1u << 0)
#define FX_HJ_INT_ERROR      (1u << 1)

/* Ring sizes, as log2 of the entry count */
#define FX_HJ_RING_SIZE_LOG2_MIN 1u
#define FX_HJ_RING_SIZE_LOG2_MAX 12u

/* Opcodes */
#define FX_HJ_OP_PARTITION 1u
#define FX_HJ_OP_BUILD     2u
#define FX_HJ_OP_PROBE     3u

/* Descriptor flags */
#define FX_HJ_FLAG_HASH       (1u << 0)
#define FX_HJ_FLAG_JOIN_SHIFT 1u
#define FX_HJ_FLAG_JOIN_MASK  (3u << 1)
#define FX_HJ_JOIN_INNER      0u
#define FX_HJ_JOIN_SEMI       1u
#define FX_HJ_JOIN_ANTI       2u

/* Completion statuses */
#define FX_HJ_CPL_OK             0u
#define FX_HJ_CPL_INVALID        1u
#define FX_HJ_CPL_TABLE_FULL     2u
#define FX_HJ_CPL_NO_TABLE       3u
#define FX_HJ_CPL_OUTPUT_FULL    4u
#define FX_HJ_CPL_COUNT_MISMATCH 5u
#define FX_HJ_CPL_MEM_ERROR      6u

/* Limits */
#define FX_HJ_TABLE_TUPLES      8192u
#define FX_HJ_PARTITION_BITS_MAX 8u
#define FX_HJ_INNER_RECORD_BYTES 32u
#define FX_HJ_HALF_RECORD_BYTES  16u

struct fx_hj_tuple {
  uint64_t key;
  uint64_t payload;
};

struct fx_hj_desc {
  uint8_t  opcode;
  uint8_t  flags;
  uint8_t  bits;
  uint8_t  shift;
  uint32_t user_tag;
  uint64_t input_base;
  uint32_t count;
  uint32_t skip;
  uint64_t output_base;
  uint32_t capacity;
  uint32_t reserved0;
  uint64_t table_base;
  uint64_t reserved1[2];
};

struct fx_hj_cpl {
  uint32_t user_tag;
  uint8_t  opcode;
  uint8_t  status;
  uint8_t  phase;
  uint8_t  reserved0;
  uint32_t tuples;
  uint32_t next_records;
  uint32_t bytes_written;
  uint32_t reserved1[3];
};

struct fx_hj_partition_entry {
  uint32_t start;
  uint32_t count;
};

#endif
