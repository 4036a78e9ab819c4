/* Forssa-IDX register map and memory formats */
#ifndef FX_REGS_H
#define FX_REGS_H

#include <stdint.h>

#define FX_ID_VALUE 0x46580001u

/* Global registers */
#define FX_REG_ID                0x000u
#define FX_REG_CTRL              0x004u
#define FX_REG_STATUS            0x008u
#define FX_REG_FATAL_CAUSE       0x00Cu
#define FX_REG_INT_STATUS        0x010u
#define FX_REG_INT_ENABLE        0x014u
#define FX_REG_POOL_BASE_LO      0x020u
#define FX_REG_POOL_BASE_HI      0x024u
#define FX_REG_POOL_SIZE         0x028u
#define FX_REG_BUMP              0x02Cu
#define FX_REG_AVAILABLE         0x030u
#define FX_REG_STACK_DEPTH       0x034u
#define FX_REG_LIMBO_COUNT       0x038u
#define FX_REG_FREE_LIST_BASE_LO 0x03Cu
#define FX_REG_FREE_LIST_BASE_HI 0x040u
#define FX_REG_TREE_SEL          0x060u
#define FX_REG_TREE_ROOT         0x064u
#define FX_REG_TREE_INFO         0x068u
#define FX_REG_TREE_CMD          0x06Cu
#define FX_REG_TREE_CSN          0x070u

/* CTRL */
#define FX_CTRL_ENABLE (1u << 0)
#define FX_CTRL_FLUSH  (1u << 1)

/* STATUS */
#define FX_STATUS_IDLE       (1u << 0)
#define FX_STATUS_FATAL      (1u << 1)
#define FX_STATUS_FLUSH_BUSY (1u << 2)
#define FX_STATUS_REG_REJECT (1u << 3)
#define FX_STATUS_TREE_FAULT (1u << 4)

/* FATAL_CAUSE */
#define FX_FATAL_NODE_WRITE   (1u << 0)
#define FX_FATAL_CPL_WRITE    (1u << 1)
#define FX_FATAL_MODIFY_READ  (1u << 2)

/* INT_STATUS and INT_ENABLE */
#define FX_INT_CPL(n)         (1u << (n))
#define FX_INT_FETCH_ERROR(n) (1u << (8 + (n)))
#define FX_INT_FATAL          (1u << 16)

/* Address fields */
#define FX_POOL_BASE_LO_MASK      0xFFFFFE00u
#define FX_FREE_LIST_BASE_LO_MASK 0xFFFFFF80u
#define FX_BASE_HI_MASK           0x0000FFFFu

/* TREE_SEL, TREE_INFO and TREE_CMD */
#define FX_TREE_SEL_MASK          0x3Fu
#define FX_TREE_INFO_HEIGHT_MASK  0xFu
#define FX_TREE_INFO_PIN          (1u << 8)
#define FX_TREE_INFO_VERSION_SHIFT 16
#define FX_TREE_INFO_VERSION_MASK (0xFFFFu << 16)
#define FX_TREE_CMD_COMMIT        (1u << 0)
#define FX_NODE_NONE              0xFFFFFFFFu

/* Rings */
#define FX_NUM_RINGS       8u
#define FX_RING_BASE(n)    (0x100u + 0x40u * (n))
#define FX_RING_SQ_BASE_LO 0x00u
#define FX_RING_SQ_BASE_HI 0x04u
#define FX_RING_SQ_SIZE    0x08u
#define FX_RING_SQ_TAIL    0x0Cu
#define FX_RING_SQ_HEAD    0x10u
#define FX_RING_CQ_BASE_LO 0x14u
#define FX_RING_CQ_BASE_HI 0x18u
#define FX_RING_CQ_SIZE    0x1Cu
#define FX_RING_CQ_HEAD    0x20u
#define FX_RING_CQ_TAIL    0x24u
#define FX_RING_CTRL       0x28u
#define FX_RING_STATUS     0x2Cu
#define FX_RING_REG(n, offset) (FX_RING_BASE(n) + (offset))

#define FX_SQ_BASE_LO_MASK 0xFFFFFFC0u
#define FX_CQ_BASE_LO_MASK 0xFFFFFFE0u
#define FX_RING_SIZE_LOG2_MIN 1u
#define FX_RING_SIZE_LOG2_MAX 12u

#define FX_RING_CTRL_ENABLE         (1u << 0)
#define FX_RING_STATUS_FETCH_ERROR  (1u << 0)
#define FX_RING_STATUS_ACTIVE       (1u << 1)
#define FX_RING_STATUS_ENABLE_REFUSED (1u << 2)

/* Opcodes */
#define FX_OP_SEARCH     0x01u
#define FX_OP_INSERT     0x02u
#define FX_OP_DELETE     0x03u
#define FX_OP_PRED       0x04u
#define FX_OP_SUCC       0x05u
#define FX_OP_MIN        0x06u
#define FX_OP_MAX        0x07u
#define FX_OP_COUNT      0x08u
#define FX_OP_SCAN       0x09u
#define FX_OP_UNION      0x0Au
#define FX_OP_INTERSECT  0x0Bu
#define FX_OP_DIFFERENCE 0x0Cu

/* Completion status */
#define FX_STATUS_OK               0u
#define FX_STATUS_NOT_FOUND        1u
#define FX_STATUS_NO_SPACE         2u
#define FX_STATUS_INVALID          3u
#define FX_STATUS_OUTPUT_NOT_EMPTY 4u
#define FX_STATUS_MEM_ERROR        5u

/* Descriptor flags */
#define FX_DESC_RESULT_WRITE        (1u << 0)
#define FX_DESC_RESULT_INDEX(r)     (((uint8_t)(r) & 3u) << 1)

/* Key composition field */
#define FX_COMPOSE_ENABLE           (1u << 0)
#define FX_COMPOSE_SRC(r)           (((uint32_t)(r) & 3u) << 1)
#define FX_COMPOSE_VALUE_HALF       (1u << 3)
#define FX_COMPOSE_SRC_OFFSET(s)    (((uint32_t)(s) & 0x3Fu) << 4)
#define FX_COMPOSE_DST_OFFSET(d)    (((uint32_t)(d) & 0x3Fu) << 10)
#define FX_COMPOSE_WIDTH(w)         (((uint32_t)(w) & 0x7Fu) << 16)

/* Completion byte 19 */
#define FX_CPL_STATUS_MASK 0x0Fu
#define FX_CPL_REPLACED    (1u << 4)
#define FX_CPL_PHASE       (1u << 7)

/* Descriptor, 64 bytes, little-endian */
struct fx_desc {
  uint64_t key;
  uint64_t upper_key;
  uint64_t value;
  uint64_t out_addr;
  uint16_t tag;
  uint8_t opcode;
  uint8_t flags;
  uint8_t tree_a;
  uint8_t tree_b;
  uint8_t tree_out;
  uint8_t reserved0;
  uint32_t max_count;
  uint32_t reserved1;
  uint32_t compose[4];
};

/* Completion entry, 32 bytes, little-endian */
struct fx_cpl {
  uint64_t key;
  uint64_t value;
  uint16_t tag;
  uint8_t opcode;
  uint8_t status;
  uint32_t csn_a;
  uint32_t csn_b;
  uint32_t csn_out;
};

_Static_assert(sizeof(struct fx_desc) == 64, "descriptor is 64 bytes");
_Static_assert(sizeof(struct fx_cpl) == 32, "completion is 32 bytes");

#endif
