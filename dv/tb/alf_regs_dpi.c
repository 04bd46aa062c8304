/* Register header values for the testbench mirror check */
#include <stddef.h>
#include <string.h>

#include "alf_regs.h"

struct entry {
  const char *name;
  long long value;
};

#define ENTRY(n) {#n, (long long)(n)}

static const struct entry fixed[] = {
    ENTRY(ALF_NUM_QUEUES),
    ENTRY(ALF_NUM_PSETS),
    ENTRY(ALF_NUM_RATES),
    ENTRY(ALF_RING_LOG2_MIN),
    ENTRY(ALF_RING_LOG2_MAX),
    ENTRY(ALF_ID_VALUE),
    ENTRY(ALF_REG_ID),
    ENTRY(ALF_REG_CONFIG),
    ENTRY(ALF_REG_IRQ_STATUS),
    ENTRY(ALF_REG_IRQ_ENABLE),
    ENTRY(ALF_REG_LEAD_TIME),
    ENTRY(ALF_REG_INPUT_TIMEOUT),
    ENTRY(ALF_REG_EPOCH),
    ENTRY(ALF_REG_DROP_COUNT_LO),
    ENTRY(ALF_REG_DROP_COUNT_HI),
    ENTRY(ALF_CONFIG_ENGINES_SHIFT),
    ENTRY(ALF_CONFIG_ENGINES_MASK),
    ENTRY(ALF_CONFIG_LANES_SHIFT),
    ENTRY(ALF_CONFIG_LANES_MASK),
    ENTRY(ALF_CONFIG_K_MAX_SHIFT),
    ENTRY(ALF_CONFIG_K_MAX_MASK),
    ENTRY(ALF_IRQ_CPL_SHIFT),
    ENTRY(ALF_IRQ_CPL_MASK),
    ENTRY(ALF_IRQ_ERR_SHIFT),
    ENTRY(ALF_IRQ_ERR_MASK),
    ENTRY(ALF_LEAD_TIME_MASK),
    ENTRY(ALF_LEAD_TIME_RESET),
    ENTRY(ALF_INPUT_TIMEOUT_MASK),
    ENTRY(ALF_INPUT_TIMEOUT_RESET),
    ENTRY(ALF_EPOCH_MASK),
    ENTRY(ALF_Q_STRIDE),
    ENTRY(ALF_Q_DQ_BASE_LO),
    ENTRY(ALF_Q_DQ_BASE_HI),
    ENTRY(ALF_Q_DQ_SIZE),
    ENTRY(ALF_Q_DQ_PROD),
    ENTRY(ALF_Q_DQ_CONS),
    ENTRY(ALF_Q_CQ_BASE_LO),
    ENTRY(ALF_Q_CQ_BASE_HI),
    ENTRY(ALF_Q_CQ_SIZE),
    ENTRY(ALF_Q_CQ_PROD),
    ENTRY(ALF_Q_CQ_CONS),
    ENTRY(ALF_Q_CTRL),
    ENTRY(ALF_Q_STATUS),
    ENTRY(ALF_Q_BASE_LO_MASK),
    ENTRY(ALF_Q_SIZE_MASK),
    ENTRY(ALF_Q_INDEX_MASK),
    ENTRY(ALF_Q_CTRL_ENABLE),
    ENTRY(ALF_Q_STATUS_BUSY),
    ENTRY(ALF_STAT_STRIDE),
    ENTRY(ALF_STAT_BLOCKS),
    ENTRY(ALF_STAT_CRC_FAIL),
    ENTRY(ALF_STAT_CLIPPED),
    ENTRY(ALF_STAT_ENC_BLOCKS),
    ENTRY(ALF_STAT_DEC_ERRORS),
    ENTRY(ALF_STAT_ENC_ERRORS),
    ENTRY(ALF_STAT_LAST_ERROR),
    ENTRY(ALF_STAT_LO),
    ENTRY(ALF_STAT_HI),
    ENTRY(ALF_STAT_LAST_ERROR_DEC_SHIFT),
    ENTRY(ALF_STAT_LAST_ERROR_DEC_MASK),
    ENTRY(ALF_STAT_LAST_ERROR_ENC_SHIFT),
    ENTRY(ALF_STAT_LAST_ERROR_ENC_MASK),
    ENTRY(ALF_PS_STRIDE),
    ENTRY(ALF_PS_CTRL),
    ENTRY(ALF_PS_P),
    ENTRY(ALF_PS_CRC),
    ENTRY(ALF_PS_CTRL_VALID),
    ENTRY(ALF_PS_CTRL_CODE_SHIFT),
    ENTRY(ALF_PS_CTRL_CODE_MASK),
    ENTRY(ALF_PS_CTRL_EXT_SCALE_SHIFT),
    ENTRY(ALF_PS_CTRL_EXT_SCALE_MASK),
    ENTRY(ALF_PS_CTRL_CRC_LEN_SHIFT),
    ENTRY(ALF_PS_CTRL_CRC_LEN_MASK),
    ENTRY(ALF_PS_PERM_MASK),
    ENTRY(ALF_PS_CRC_POLY_MASK),
    ENTRY(ALF_PS_MASK_DATA_SHIFT),
    ENTRY(ALF_PS_MASK_DATA_MASK),
    ENTRY(ALF_PS_MASK_PARITY_SHIFT),
    ENTRY(ALF_PS_MASK_PARITY_MASK),
    ENTRY(ALF_PS_PER_MASK),
    ENTRY(ALF_PS_PER_REP_SHIFT),
    ENTRY(ALF_PS_PER_REP_MASK),
    ENTRY(ALF_DESC_BYTES),
    ENTRY(ALF_DESC_TAG),
    ENTRY(ALF_DESC_CTRL),
    ENTRY(ALF_DESC_BLOCK),
    ENTRY(ALF_DESC_OUT_ADDR),
    ENTRY(ALF_DESC_HARQ_SRC),
    ENTRY(ALF_DESC_HARQ_DST),
    ENTRY(ALF_DESC_OP_SHIFT),
    ENTRY(ALF_DESC_OP_MASK),
    ENTRY(ALF_DESC_PSET_SHIFT),
    ENTRY(ALF_DESC_PSET_MASK),
    ENTRY(ALF_DESC_RATE_SHIFT),
    ENTRY(ALF_DESC_RATE_MASK),
    ENTRY(ALF_DESC_MAX_ITER_SHIFT),
    ENTRY(ALF_DESC_MAX_ITER_MASK),
    ENTRY(ALF_DESC_ET),
    ENTRY(ALF_DESC_HARQ_COMBINE),
    ENTRY(ALF_DESC_HARQ_STORE),
    ENTRY(ALF_DESC_HARQ_FMT),
    ENTRY(ALF_DESC_CTRL_RSVD_MASK),
    ENTRY(ALF_DESC_K_SHIFT),
    ENTRY(ALF_DESC_K_MASK),
    ENTRY(ALF_DESC_LLR_SCALE_SHIFT),
    ENTRY(ALF_DESC_LLR_SCALE_MASK),
    ENTRY(ALF_DESC_BLOCK_RSVD_MASK),
    ENTRY(ALF_OP_DECODE),
    ENTRY(ALF_OP_ENCODE),
    ENTRY(ALF_CPL_BYTES),
    ENTRY(ALF_HDR_BYTES),
    ENTRY(ALF_CPL_TAG),
    ENTRY(ALF_CPL_STATUS_WORD),
    ENTRY(ALF_CPL_COUNTS),
    ENTRY(ALF_CPL_BLOCK),
    ENTRY(ALF_CPL_STATUS_SHIFT),
    ENTRY(ALF_CPL_STATUS_MASK),
    ENTRY(ALF_CPL_ITERATIONS_SHIFT),
    ENTRY(ALF_CPL_ITERATIONS_MASK),
    ENTRY(ALF_CPL_QUEUE_SHIFT),
    ENTRY(ALF_CPL_QUEUE_MASK),
    ENTRY(ALF_CPL_DESC_INDEX_SHIFT),
    ENTRY(ALF_CPL_DESC_INDEX_MASK),
    ENTRY(ALF_CPL_CLIP_COUNT_SHIFT),
    ENTRY(ALF_CPL_CLIP_COUNT_MASK),
    ENTRY(ALF_CPL_NONZERO_COUNT_SHIFT),
    ENTRY(ALF_CPL_NONZERO_COUNT_MASK),
    ENTRY(ALF_CPL_K_SHIFT),
    ENTRY(ALF_CPL_K_MASK),
    ENTRY(ALF_OUT_HD_OFFSET),
    ENTRY(ALF_HARQ_HDR_COUNT_WORD),
    ENTRY(ALF_HARQ_HDR_COUNT_SHIFT),
    ENTRY(ALF_HARQ_HDR_COUNT_MASK),
    ENTRY(ALF_HARQ_HDR_FORMAT_SHIFT),
    ENTRY(ALF_HARQ_HDR_FORMAT_MASK),
    ENTRY(ALF_HARQ_HDR_CODE_SHIFT),
    ENTRY(ALF_HARQ_HDR_CODE_MASK),
    ENTRY(ALF_CODE_BINARY),
    ENTRY(ALF_CODE_DUO),
    ENTRY(ALF_HARQ_FMT_SUMS),
    ENTRY(ALF_HARQ_FMT_CODES),
    ENTRY(ALF_ST_OK),
    ENTRY(ALF_ST_CRC_FAIL),
    ENTRY(ALF_ST_NO_CRC),
    ENTRY(ALF_ST_DESC_INVALID),
    ENTRY(ALF_ST_PSET_INVALID),
    ENTRY(ALF_ST_K_INVALID),
    ENTRY(ALF_ST_INPUT_LABEL),
    ENTRY(ALF_ST_INPUT_SHORT),
    ENTRY(ALF_ST_INPUT_LONG),
    ENTRY(ALF_ST_INPUT_TIMEOUT),
    ENTRY(ALF_ST_HARQ_MISMATCH),
    ENTRY(ALF_ST_ILV_COLLISION),
    ENTRY(ALF_ST_BUS_ERROR),
    ENTRY(ALF_CHECK_SALT),
    ENTRY(ALF_CHECK_FOLD_MASK),
    ENTRY(ALF_CHECK_EPOCH_SHIFT),
    ENTRY(ALF_CHECK_EPOCH_MASK),
    ENTRY(ALF_TUSER_ID_MASK),
    ENTRY(ALF_TUSER_CHECK_SHIFT),
    ENTRY(ALF_TUSER_CHECK_MASK),
    ENTRY(ALF_AXI_ID_DESC),
    ENTRY(ALF_AXI_ID_CPL),
    ENTRY(ALF_AXI_ID_HARQ_RD),
    ENTRY(ALF_AXI_ID_HARQ_WR),
    {"sizeof_desc", (long long)sizeof(struct alf_desc)},
    {"sizeof_cpl", (long long)sizeof(struct alf_cpl)},
    {"offsetof_desc_out_addr", (long long)offsetof(struct alf_desc, out_addr)},
    {"offsetof_desc_harq_src", (long long)offsetof(struct alf_desc, harq_src)},
    {"offsetof_desc_harq_dst", (long long)offsetof(struct alf_desc, harq_dst)},
    {"offsetof_desc_block", (long long)offsetof(struct alf_desc, block)},
    {"offsetof_cpl_counts", (long long)offsetof(struct alf_cpl, counts)},
    {"offsetof_cpl_block", (long long)offsetof(struct alf_cpl, block)},
};

#ifdef __cplusplus
extern "C" long long alf_regs_c_value(const char *name, int arg);
#endif

/* Look up one constant; indexed macros take arg */
long long alf_regs_c_value(const char *name, int arg) {
  size_t i;
  unsigned a = (unsigned)arg;

  if (strcmp(name, "ALF_Q_BASE") == 0) return ALF_Q_BASE(a);
  if (strcmp(name, "ALF_STAT_BASE") == 0) return ALF_STAT_BASE(a);
  if (strcmp(name, "ALF_PS_BASE") == 0) return ALF_PS_BASE(a);
  if (strcmp(name, "ALF_PS_S") == 0) return ALF_PS_S(a);
  if (strcmp(name, "ALF_PS_MASK") == 0) return ALF_PS_MASK(a);
  if (strcmp(name, "ALF_PS_PER") == 0) return ALF_PS_PER(a);
  if (strcmp(name, "ALF_IRQ_CPL") == 0) return ALF_IRQ_CPL(a);
  if (strcmp(name, "ALF_IRQ_ERR") == 0) return ALF_IRQ_ERR(a);
  if (strcmp(name, "ALF_AXI_ID_OUT") == 0) return ALF_AXI_ID_OUT(a);

  /* Check word and TUSER helpers, with the epoch in bits 23:16 of arg and the number below */
  if (strcmp(name, "alf_check_word") == 0) return alf_check_word(a >> 16, a & 0xFFFFu);
  if (strcmp(name, "alf_tuser") == 0) return alf_tuser(a >> 16, a & 0xFFFFu);
  for (i = 0; i < sizeof(fixed) / sizeof(fixed[0]); i++) {
    if (strcmp(name, fixed[i].name) == 0) return fixed[i].value;
  }
  return -1;
}
