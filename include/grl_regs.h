#ifndef GRL_REGS_H
#define GRL_REGS_H

#include <stdint.h>

/* register offsets from the APB base */
#define GRL_ID              0x000u
#define GRL_CTRL            0x004u
#define GRL_STATUS          0x008u
#define GRL_INT_STATUS      0x00Cu
#define GRL_INT_ENABLE      0x010u
#define GRL_SQ_BASE_LO      0x020u
#define GRL_SQ_BASE_HI      0x024u
#define GRL_SQ_SIZE         0x028u
#define GRL_SQ_TAIL         0x02Cu
#define GRL_SQ_HEAD         0x030u
#define GRL_CQ_BASE_LO      0x040u
#define GRL_CQ_BASE_HI      0x044u
#define GRL_CQ_SIZE         0x048u
#define GRL_CQ_HEAD         0x04Cu
#define GRL_CQ_TAIL         0x050u
#define GRL_ABORT           0x060u
#define GRL_ABORT_IGNORED   0x064u
#define GRL_CT_CTRL         0x080u
#define GRL_CT_COUNT        0x084u
#define GRL_CT_ADDR         0x088u
#define GRL_CT_DATA         0x08Cu
#define GRL_NAND_TIMEOUT    0x090u
#define GRL_NAND_FAULT      0x094u
#define GRL_RETRY(page_type, k)  (0x100u + 0x40u * (page_type) + 4u * (k))
#define GRL_SOFT_CFG(page_type)  (0x124u + 0x40u * (page_type))
#define GRL_LLR(page_type, wide, wl_group, word) \
  (0x200u + 0x40u * (page_type) + 0x20u * (wide) + 0x8u * (wl_group) + 4u * (word))
/* enterprise build only; unmapped (PSLVERR) in the client build */
#define GRL_SOFT_WIDEST(page_type)  (0x128u + 0x40u * (page_type))
#define GRL_LLR_WIDEST(page_type, wl_group, word) \
  (0x300u + 0x40u * (page_type) + 0x10u * (wl_group) + 4u * (word))

/* ID */
#define GRL_ID_MAGIC_SHIFT      16
#define GRL_ID_MAGIC            0x4C44u
#define GRL_ID_VERSION_SHIFT    8
#define GRL_ID_VERSION_MASK     0xFFu
#define GRL_ID_ENTERPRISE       (1u << 0)
#define GRL_ID_SOFT_CORES_SHIFT 1
#define GRL_ID_SOFT_CORES_MASK  0x7u
#define GRL_ID_STREAMS_SHIFT    4
#define GRL_ID_STREAMS_MASK     0x3u

/* CTRL, STATUS, interrupts */
#define GRL_CTRL_ENABLE             (1u << 0)
#define GRL_STATUS_FATAL            (1u << 0)
#define GRL_STATUS_FETCH_ERROR      (1u << 1)
#define GRL_STATUS_CPL_ERROR        (1u << 2)
#define GRL_STATUS_IN_FLIGHT_SHIFT  8
#define GRL_STATUS_IN_FLIGHT_MASK   0x7Fu
#define GRL_INT_CPL                 (1u << 0)
#define GRL_INT_FATAL               (1u << 1)
#define GRL_INT_NAND_FAULT          (1u << 2)

/* rings */
#define GRL_RING_LOG2_MIN           1u
#define GRL_RING_LOG2_MAX           12u
#define GRL_RING_INDEX_MASK         0xFFFu
#define GRL_CQ_TAIL_PHASE           (1u << 16)

/* code table */
#define GRL_CT_CTRL_FLIP            (1u << 0)
#define GRL_CT_CTRL_PENDING         (1u << 0)
#define GRL_CT_CTRL_ACTIVE_BANK     (1u << 1)
#define GRL_CT_COUNT_BANK0_MASK     0x7Fu
#define GRL_CT_COUNT_BANK1_SHIFT    16
#define GRL_CT_ADDR_BANK            (1u << 16)
#define GRL_CT_INDEX_RECORD(code, word)   (8u * (code) + (word))
#define GRL_CT_INDEX_LAYER(code, edge)    (0x1000u + 256u * (code) + (edge))
#define GRL_CT_INDEX_COLUMN(code, edge)   (0x1800u + 256u * (code) + (edge))
#define GRL_CT_EDGE(row, col, shift, last) \
  (((uint32_t)(last) << 19) | ((uint32_t)(row) << 16) | ((uint32_t)(col) << 9) | (uint32_t)(shift))

/* nand channel time-out */
#define GRL_NAND_TIMEOUT_MASK       0xFFFFFFu
#define GRL_NAND_TIMEOUT_RESET      0x100000u
#define GRL_NAND_FAULT_STREAM(s)    (1u << (s))
#define GRL_NAND_FAULT_CAUGHT(s)    (1u << (8 + (s)))

/* soft settings */
#define GRL_SOFT_CFG_STEP_MASK      0xFFu
#define GRL_SOFT_CFG_WIDE_SHIFT     16
#define GRL_SOFT_CFG_WIDE_MASK      0x1FFFu
#define GRL_SOFT_WIDEST_STEP_MASK   0xFFu
#define GRL_SOFT_WIDEST_SHIFT       16
#define GRL_SOFT_WIDEST_MASK        0x1FFFu
#define GRL_SOFT_WIDEST_RESET       0x1FFF0000u

/* llr tables: entry e of a table, in word e / 4; the client build maps wordline group 0 only */
#define GRL_LLR_ENTRIES             8u
#define GRL_LLR_WIDEST_ENTRIES      16u
#define GRL_LLR_WORD(e)             ((e) / 4u)
#define GRL_LLR_SHIFT(e)            (8u * ((e) % 4u))
#define GRL_LLR_MASK                0x1Fu
#define GRL_LLR_REFUSED             0x10u
#define GRL_LLR_FIELD(e, llr)       (((uint32_t)(llr) & GRL_LLR_MASK) << GRL_LLR_SHIFT(e))

/* statistics: every counter reads its snapshot, taken by GRL_STATS_CTRL_SNAPSHOT */
#define GRL_STATS_CTRL              0x400u
#define GRL_STATS_CTRL_SNAPSHOT     (1u << 0)
#define GRL_STATS_CTRL_CLEAR        (1u << 1)
#define GRL_STATS_JOBS              0x404u
#define GRL_STATS_SENSES            0x408u
#define GRL_STATS_CORRECTED         0x40Cu
#define GRL_STATS_CHECK_PASS        0x410u
#define GRL_STATS_CHECK_FAIL        0x414u
#define GRL_STATS_STATUS(status)    (0x440u + 4u * (status))
#define GRL_STATS_W0_HIST(bin)      (0x480u + 4u * (bin))
#define GRL_STATS_HARD_ITER(bin)    (0x4C0u + 4u * (bin))
#define GRL_STATS_SOFT_ITER(bin)    (0x500u + 4u * (bin))
#define GRL_STATS_BINS              16u
#define GRL_STATS_W0_BIN_SHIFT      7
#define GRL_STATS_REGION(stream, page_type, word) \
  (0x600u + 0x80u * (stream) + 0x20u * (page_type) + 4u * (word))
#define GRL_STATS_REGION_OFFSET_WORD 4u
#define GRL_STATS_REGION_VALID      (1u << 8)
#define GRL_STATS_REGION_SENSES_SHIFT 12
#define GRL_STATS_REGION_SENSES_MASK  0xFu
/* enterprise build only: counts of a = 4 to 7 of a 15-sense record */
#define GRL_STATS_REGION_WIDEST(stream, page_type, word) \
  (0x700u + 0x40u * (stream) + 0x10u * (page_type) + 4u * (word))

/* opcodes and status codes */
#define GRL_OP_READ     0x01u
#define GRL_OP_ENCODE   0x02u

enum grl_status {
  GRL_ST_OK = 0x00,
  GRL_ST_UNCORRECTABLE = 0x01,
  GRL_ST_CHECK_MISMATCH = 0x02,
  GRL_ST_ABORTED = 0x03,
  GRL_ST_NAND_ERROR = 0x04,
  GRL_ST_HOST_READ_ERROR = 0x05,
  GRL_ST_HOST_WRITE_ERROR = 0x06,
  GRL_ST_INVALID_DESC = 0x07,
  GRL_ST_BAD_CODE = 0x08,
  GRL_ST_TAG_IN_USE = 0x09
};

#define GRL_STEP_DEFAULT  0u
#define GRL_STEP_SOFT     9u
#define GRL_STEP_NONE     15u

/* descriptor, 32 bytes in the submission ring */
struct grl_desc {
  uint32_t word0;       /* 7:0 opcode, 13:8 tag, 18:16 code, 20 stream, 25:24 page type,
                           27:26 wordline group, 28 stop after default, 29 start at soft,
                           30 soft wide, 31 soft widest */
  uint32_t page_addr;
  uint32_t word2;       /* 3:0 retries, 8:4 sense budget, 23:16 soft center offset */
  uint32_t cookie;
  uint64_t buf_addr;    /* 32-byte aligned */
  uint32_t reserved[2];
};

#define GRL_DESC_WORD0(opcode, tag, code, stream, page_type, wl_group, flags) \
  ((uint32_t)(opcode) | ((uint32_t)(tag) << 8) | ((uint32_t)(code) << 16) | \
   ((uint32_t)(stream) << 20) | ((uint32_t)(page_type) << 24) | ((uint32_t)(wl_group) << 26) | \
   (uint32_t)(flags))
#define GRL_DESC_STOP_DEFAULT  (1u << 28)
#define GRL_DESC_START_SOFT    (1u << 29)
#define GRL_DESC_SOFT_WIDE     (1u << 30)
#define GRL_DESC_SOFT_WIDEST   (1u << 31)
#define GRL_DESC_WORD2(retries, budget, soft_center) \
  ((uint32_t)(retries) | ((uint32_t)(budget) << 4) | ((uint32_t)(uint8_t)(soft_center) << 16))

/* completion entry, 32 bytes in the completion ring */
struct grl_cpl {
  uint32_t word0;       /* 0 phase, 13:8 tag, 23:16 status, 27:24 step */
  uint32_t word1;       /* 7:0 iterations, 15:8 senses, 31:16 corrected bits */
  uint32_t word2;       /* 15:0 initial syndrome weight, 31:16 final syndrome weight */
  uint32_t word3;       /* 7:0 best reference offset */
  uint32_t cookie;
  uint32_t reserved[3];
};

_Static_assert(sizeof(struct grl_desc) == 32, "descriptor is one 32-byte beat");
_Static_assert(sizeof(struct grl_cpl) == 32, "completion entry is one 32-byte beat");

#define GRL_CPL_PHASE(word0)   ((word0) & 1u)
#define GRL_CPL_TAG(word0)     (((word0) >> 8) & 0x3Fu)
#define GRL_CPL_STATUS(word0)  (((word0) >> 16) & 0xFFu)
#define GRL_CPL_STEP(word0)    (((word0) >> 24) & 0xFu)

#endif
