/* Allegheny-FEC register map */
#ifndef ALF_REGS_H
#define ALF_REGS_H

#include <stdint.h>

/* Block sizes */
#define ALF_NUM_QUEUES 4u
#define ALF_NUM_PSETS 16u
#define ALF_NUM_RATES 8u
#define ALF_RING_LOG2_MIN 2u
#define ALF_RING_LOG2_MAX 12u
#define ALF_ID_VALUE 0x414C4631u

/* Global registers */
#define ALF_REG_ID 0x000u
#define ALF_REG_CONFIG 0x004u
#define ALF_REG_IRQ_STATUS 0x010u
#define ALF_REG_IRQ_ENABLE 0x014u
#define ALF_REG_LEAD_TIME 0x018u
#define ALF_REG_INPUT_TIMEOUT 0x01Cu
#define ALF_REG_EPOCH 0x020u
#define ALF_REG_DROP_COUNT_LO 0x024u
#define ALF_REG_DROP_COUNT_HI 0x028u

/* CONFIG fields */
#define ALF_CONFIG_ENGINES_SHIFT 0u
#define ALF_CONFIG_ENGINES_MASK 0x000000FFu
#define ALF_CONFIG_LANES_SHIFT 8u
#define ALF_CONFIG_LANES_MASK 0x0000FF00u
#define ALF_CONFIG_K_MAX_SHIFT 16u
#define ALF_CONFIG_K_MAX_MASK 0xFFFF0000u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define ALF_IRQ_CPL_SHIFT 0u
#define ALF_IRQ_CPL_MASK 0x0000000Fu
#define ALF_IRQ_ERR_SHIFT 8u
#define ALF_IRQ_ERR_MASK 0x00000F00u
#define ALF_IRQ_CPL(q) (1u << (ALF_IRQ_CPL_SHIFT + (q)))
#define ALF_IRQ_ERR(q) (1u << (ALF_IRQ_ERR_SHIFT + (q)))

/* Timing and epoch fields */
#define ALF_LEAD_TIME_MASK 0x0000FFFFu
#define ALF_LEAD_TIME_RESET 1632u
#define ALF_INPUT_TIMEOUT_MASK 0x00FFFFFFu
#define ALF_INPUT_TIMEOUT_RESET 2048u
#define ALF_EPOCH_MASK 0x000000FFu

/* Queue registers */
#define ALF_Q_BASE(q) (0x100u + 0x40u * (q))
#define ALF_Q_STRIDE 0x40u
#define ALF_Q_DQ_BASE_LO 0x00u
#define ALF_Q_DQ_BASE_HI 0x04u
#define ALF_Q_DQ_SIZE 0x08u
#define ALF_Q_DQ_PROD 0x0Cu
#define ALF_Q_DQ_CONS 0x10u
#define ALF_Q_CQ_BASE_LO 0x14u
#define ALF_Q_CQ_BASE_HI 0x18u
#define ALF_Q_CQ_SIZE 0x1Cu
#define ALF_Q_CQ_PROD 0x20u
#define ALF_Q_CQ_CONS 0x24u
#define ALF_Q_CTRL 0x28u
#define ALF_Q_STATUS 0x2Cu
#define ALF_Q_REG(q, r) (ALF_Q_BASE(q) + (r))

/* Queue register fields */
#define ALF_Q_BASE_LO_MASK 0xFFFFFFC0u
#define ALF_Q_SIZE_MASK 0x0000000Fu
#define ALF_Q_INDEX_MASK 0x0000FFFFu
#define ALF_Q_CTRL_ENABLE 0x00000001u
#define ALF_Q_STATUS_BUSY 0x00000001u

/* Statistics registers, 64-bit counters read low word first */
#define ALF_STAT_BASE(q) (0x200u + 0x40u * (q))
#define ALF_STAT_STRIDE 0x40u
#define ALF_STAT_BLOCKS 0x00u
#define ALF_STAT_CRC_FAIL 0x08u
#define ALF_STAT_CLIPPED 0x10u
#define ALF_STAT_ENC_BLOCKS 0x18u
#define ALF_STAT_DEC_ERRORS 0x20u
#define ALF_STAT_ENC_ERRORS 0x28u
#define ALF_STAT_LAST_ERROR 0x30u
#define ALF_STAT_LO 0x0u
#define ALF_STAT_HI 0x4u
#define ALF_STAT_REG(q, r) (ALF_STAT_BASE(q) + (r))

#define ALF_STAT_LAST_ERROR_DEC_SHIFT 0u
#define ALF_STAT_LAST_ERROR_DEC_MASK 0x000000FFu
#define ALF_STAT_LAST_ERROR_ENC_SHIFT 8u
#define ALF_STAT_LAST_ERROR_ENC_MASK 0x0000FF00u

/* Read a 64-bit counter whose low word is at offset lo, low word first */
static inline uint64_t alf_read_counter(uint32_t (*read32)(uint32_t offset), uint32_t lo) {
  uint64_t low = read32(lo);
  uint64_t high = read32(lo + ALF_STAT_HI);
  return (high << 32) | low;
}

/* Parameter set registers */
#define ALF_PS_BASE(n) (0x1000u + 0x80u * (n))
#define ALF_PS_STRIDE 0x80u
#define ALF_PS_CTRL 0x00u
#define ALF_PS_P 0x04u
#define ALF_PS_S(l) (0x08u + 4u * (l))
#define ALF_PS_CRC 0x18u
#define ALF_PS_MASK(r) (0x40u + 8u * (r))
#define ALF_PS_PER(r) (0x44u + 8u * (r))
#define ALF_PS_REG(n, r) (ALF_PS_BASE(n) + (r))

/* Parameter set fields */
#define ALF_PS_CTRL_VALID 0x00000001u
#define ALF_PS_CTRL_CODE_SHIFT 1u
#define ALF_PS_CTRL_CODE_MASK 0x00000006u
#define ALF_PS_CTRL_EXT_SCALE_SHIFT 4u
#define ALF_PS_CTRL_EXT_SCALE_MASK 0x000000F0u
#define ALF_PS_CTRL_CRC_LEN_SHIFT 8u
#define ALF_PS_CTRL_CRC_LEN_MASK 0x00001F00u
#define ALF_PS_PERM_MASK 0x00001FFFu
#define ALF_PS_CRC_POLY_MASK 0x00FFFFFFu
#define ALF_PS_MASK_DATA_SHIFT 0u
#define ALF_PS_MASK_DATA_MASK 0x0000FFFFu
#define ALF_PS_MASK_PARITY_SHIFT 16u
#define ALF_PS_MASK_PARITY_MASK 0xFFFF0000u
#define ALF_PS_PER_MASK 0x0000001Fu
#define ALF_PS_PER_REP_SHIFT 8u
#define ALF_PS_PER_REP_MASK 0x00000300u

/* Descriptor, 64 bytes, little-endian */
#define ALF_DESC_BYTES 64u
#define ALF_DESC_TAG 0x00u
#define ALF_DESC_CTRL 0x04u
#define ALF_DESC_BLOCK 0x08u
#define ALF_DESC_OUT_ADDR 0x10u
#define ALF_DESC_HARQ_SRC 0x18u
#define ALF_DESC_HARQ_DST 0x20u

#define ALF_DESC_OP_SHIFT 0u
#define ALF_DESC_OP_MASK 0x0000000Fu
#define ALF_DESC_PSET_SHIFT 4u
#define ALF_DESC_PSET_MASK 0x000000F0u
#define ALF_DESC_RATE_SHIFT 8u
#define ALF_DESC_RATE_MASK 0x00000700u
#define ALF_DESC_MAX_ITER_SHIFT 12u
#define ALF_DESC_MAX_ITER_MASK 0x0001F000u
#define ALF_DESC_ET 0x00020000u
#define ALF_DESC_HARQ_COMBINE 0x00040000u
#define ALF_DESC_HARQ_STORE 0x00080000u
#define ALF_DESC_HARQ_FMT 0x00100000u
#define ALF_DESC_CTRL_RSVD_MASK 0xFFE00800u

#define ALF_DESC_K_SHIFT 0u
#define ALF_DESC_K_MASK 0x0000FFFFu
#define ALF_DESC_LLR_SCALE_SHIFT 16u
#define ALF_DESC_LLR_SCALE_MASK 0x00FF0000u
#define ALF_DESC_BLOCK_RSVD_MASK 0xFF000000u

#define ALF_OP_DECODE 1u
#define ALF_OP_ENCODE 2u

struct alf_desc {
  uint32_t tag;
  uint32_t ctrl;
  uint32_t block;
  uint32_t reserved_0c;
  uint64_t out_addr;
  uint64_t harq_src;
  uint64_t harq_dst;
  uint32_t reserved[6];
};

/* Completion record and output header, 64 bytes, little-endian */
#define ALF_CPL_BYTES 64u
#define ALF_HDR_BYTES 64u
#define ALF_CPL_TAG 0x00u
#define ALF_CPL_STATUS_WORD 0x04u
#define ALF_CPL_COUNTS 0x08u
#define ALF_CPL_BLOCK 0x0Cu

#define ALF_CPL_STATUS_SHIFT 0u
#define ALF_CPL_STATUS_MASK 0x000000FFu
#define ALF_CPL_ITERATIONS_SHIFT 8u
#define ALF_CPL_ITERATIONS_MASK 0x00001F00u
#define ALF_CPL_QUEUE_SHIFT 14u
#define ALF_CPL_QUEUE_MASK 0x0000C000u
#define ALF_CPL_DESC_INDEX_SHIFT 16u
#define ALF_CPL_DESC_INDEX_MASK 0xFFFF0000u
#define ALF_CPL_CLIP_COUNT_SHIFT 0u
#define ALF_CPL_CLIP_COUNT_MASK 0x0000FFFFu
#define ALF_CPL_NONZERO_COUNT_SHIFT 16u
#define ALF_CPL_NONZERO_COUNT_MASK 0xFFFF0000u
#define ALF_CPL_K_SHIFT 0u
#define ALF_CPL_K_MASK 0x0000FFFFu

struct alf_cpl {
  uint32_t tag;
  uint32_t status_word;
  uint32_t counts;
  uint32_t block;
  uint32_t reserved[12];
};

/* HARQ buffer header, 64 bytes, little-endian */
#define ALF_HARQ_HDR_COUNT_WORD 0x08u

#define ALF_HARQ_HDR_COUNT_SHIFT 0u
#define ALF_HARQ_HDR_COUNT_MASK 0x000000FFu
#define ALF_HARQ_HDR_FORMAT_SHIFT 16u
#define ALF_HARQ_HDR_FORMAT_MASK 0x00030000u
#define ALF_HARQ_HDR_CODE_SHIFT 18u
#define ALF_HARQ_HDR_CODE_MASK 0x000C0000u

/* CODE values of a parameter set and a HARQ header */
#define ALF_CODE_BINARY 0u
#define ALF_CODE_DUO 1u

/* HARQ_FMT and FORMAT values: 8-bit sums or 4-bit codes */
#define ALF_HARQ_FMT_SUMS 0u
#define ALF_HARQ_FMT_CODES 1u

/* Hard decisions start after the header in the output buffer */
#define ALF_OUT_HD_OFFSET 0x40u

/* Completion status codes */
#define ALF_ST_OK 0u
#define ALF_ST_CRC_FAIL 1u
#define ALF_ST_NO_CRC 2u
#define ALF_ST_DESC_INVALID 3u
#define ALF_ST_PSET_INVALID 4u
#define ALF_ST_K_INVALID 5u
#define ALF_ST_INPUT_LABEL 6u
#define ALF_ST_INPUT_SHORT 7u
#define ALF_ST_INPUT_LONG 8u
#define ALF_ST_INPUT_TIMEOUT 9u
#define ALF_ST_HARQ_MISMATCH 10u
#define ALF_ST_ILV_COLLISION 11u
#define ALF_ST_BUS_ERROR 12u

/* Input request check word and stream TUSER */
#define ALF_CHECK_SALT 0x5Au
#define ALF_CHECK_FOLD_MASK 0x00FFu
#define ALF_CHECK_EPOCH_SHIFT 8u
#define ALF_CHECK_EPOCH_MASK 0xFF00u
#define ALF_TUSER_ID_MASK 0x0000FFu
#define ALF_TUSER_CHECK_SHIFT 8u
#define ALF_TUSER_CHECK_MASK 0xFFFF00u

/* Check word of request number n (16 bits) under an epoch */
static inline uint32_t alf_check_word(uint32_t epoch, uint32_t n) {
  uint32_t reversed = 0;
  for (unsigned b = 0; b < 8u; b++) reversed |= ((n >> b) & 1u) << (7u - b);
  return ((epoch & 0xFFu) << ALF_CHECK_EPOCH_SHIFT) |
         ((reversed ^ (n >> 8) ^ ALF_CHECK_SALT) & ALF_CHECK_FOLD_MASK);
}

/* TUSER of every beat of the packet that answers request number n */
static inline uint32_t alf_tuser(uint32_t epoch, uint32_t n) {
  return (alf_check_word(epoch, n) << ALF_TUSER_CHECK_SHIFT) | (n & ALF_TUSER_ID_MASK);
}

/* Memory master IDs */
#define ALF_AXI_ID_DESC 0u
#define ALF_AXI_ID_CPL 1u
#define ALF_AXI_ID_OUT(e) (2u + (e))
#define ALF_AXI_ID_HARQ_RD 8u
#define ALF_AXI_ID_HARQ_WR 9u

#if defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(struct alf_desc) == ALF_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(struct alf_cpl) == ALF_CPL_BYTES, "completion size");
#endif

#endif
