// Register map mirror

package alf_regs_pkg;

  // Block sizes
  localparam int unsigned ALF_NUM_QUEUES = 4;
  localparam int unsigned ALF_NUM_PSETS = 16;
  localparam int unsigned ALF_NUM_RATES = 8;
  localparam int unsigned ALF_RING_LOG2_MIN = 2;
  localparam int unsigned ALF_RING_LOG2_MAX = 12;
  localparam int unsigned ALF_ID_VALUE = 32'h414C_4631;

  // Global registers
  localparam int unsigned ALF_REG_ID = 'h000;
  localparam int unsigned ALF_REG_CONFIG = 'h004;
  localparam int unsigned ALF_REG_IRQ_STATUS = 'h010;
  localparam int unsigned ALF_REG_IRQ_ENABLE = 'h014;
  localparam int unsigned ALF_REG_LEAD_TIME = 'h018;
  localparam int unsigned ALF_REG_INPUT_TIMEOUT = 'h01C;
  localparam int unsigned ALF_REG_EPOCH = 'h020;
  localparam int unsigned ALF_REG_DROP_COUNT_LO = 'h024;
  localparam int unsigned ALF_REG_DROP_COUNT_HI = 'h028;

  // CONFIG fields
  localparam int unsigned ALF_CONFIG_ENGINES_SHIFT = 0;
  localparam int unsigned ALF_CONFIG_ENGINES_MASK = 32'h0000_00FF;
  localparam int unsigned ALF_CONFIG_LANES_SHIFT = 8;
  localparam int unsigned ALF_CONFIG_LANES_MASK = 32'h0000_FF00;
  localparam int unsigned ALF_CONFIG_K_MAX_SHIFT = 16;
  localparam int unsigned ALF_CONFIG_K_MAX_MASK = 32'hFFFF_0000;

  // Interrupt bits
  localparam int unsigned ALF_IRQ_CPL_SHIFT = 0;
  localparam int unsigned ALF_IRQ_CPL_MASK = 32'h0000_000F;
  localparam int unsigned ALF_IRQ_ERR_SHIFT = 8;
  localparam int unsigned ALF_IRQ_ERR_MASK = 32'h0000_0F00;

  // Timing and epoch fields
  localparam int unsigned ALF_LEAD_TIME_MASK = 32'h0000_FFFF;
  localparam int unsigned ALF_LEAD_TIME_RESET = 1632;
  localparam int unsigned ALF_INPUT_TIMEOUT_MASK = 32'h00FF_FFFF;
  localparam int unsigned ALF_INPUT_TIMEOUT_RESET = 2048;
  localparam int unsigned ALF_EPOCH_MASK = 32'h0000_00FF;

  // Queue registers
  localparam int unsigned ALF_Q_STRIDE = 'h40;
  localparam int unsigned ALF_Q_DQ_BASE_LO = 'h00;
  localparam int unsigned ALF_Q_DQ_BASE_HI = 'h04;
  localparam int unsigned ALF_Q_DQ_SIZE = 'h08;
  localparam int unsigned ALF_Q_DQ_PROD = 'h0C;
  localparam int unsigned ALF_Q_DQ_CONS = 'h10;
  localparam int unsigned ALF_Q_CQ_BASE_LO = 'h14;
  localparam int unsigned ALF_Q_CQ_BASE_HI = 'h18;
  localparam int unsigned ALF_Q_CQ_SIZE = 'h1C;
  localparam int unsigned ALF_Q_CQ_PROD = 'h20;
  localparam int unsigned ALF_Q_CQ_CONS = 'h24;
  localparam int unsigned ALF_Q_CTRL = 'h28;
  localparam int unsigned ALF_Q_STATUS = 'h2C;

  // Queue register fields
  localparam int unsigned ALF_Q_BASE_LO_MASK = 32'hFFFF_FFC0;
  localparam int unsigned ALF_Q_SIZE_MASK = 32'h0000_000F;
  localparam int unsigned ALF_Q_INDEX_MASK = 32'h0000_FFFF;
  localparam int unsigned ALF_Q_CTRL_ENABLE = 32'h0000_0001;
  localparam int unsigned ALF_Q_STATUS_BUSY = 32'h0000_0001;

  // Statistics, 64-bit counters read low word first
  localparam int unsigned ALF_STAT_STRIDE = 'h40;
  localparam int unsigned ALF_STAT_BLOCKS = 'h00;
  localparam int unsigned ALF_STAT_CRC_FAIL = 'h08;
  localparam int unsigned ALF_STAT_CLIPPED = 'h10;
  localparam int unsigned ALF_STAT_ENC_BLOCKS = 'h18;
  localparam int unsigned ALF_STAT_DEC_ERRORS = 'h20;
  localparam int unsigned ALF_STAT_ENC_ERRORS = 'h28;
  localparam int unsigned ALF_STAT_LAST_ERROR = 'h30;
  localparam int unsigned ALF_STAT_LO = 'h0;
  localparam int unsigned ALF_STAT_HI = 'h4;
  localparam int unsigned ALF_STAT_LAST_ERROR_DEC_SHIFT = 0;
  localparam int unsigned ALF_STAT_LAST_ERROR_DEC_MASK = 32'h0000_00FF;
  localparam int unsigned ALF_STAT_LAST_ERROR_ENC_SHIFT = 8;
  localparam int unsigned ALF_STAT_LAST_ERROR_ENC_MASK = 32'h0000_FF00;

  // Parameter set registers
  localparam int unsigned ALF_PS_STRIDE = 'h80;
  localparam int unsigned ALF_PS_CTRL = 'h00;
  localparam int unsigned ALF_PS_P = 'h04;
  localparam int unsigned ALF_PS_CRC = 'h18;

  // Parameter set fields
  localparam int unsigned ALF_PS_CTRL_VALID = 32'h0000_0001;
  localparam int unsigned ALF_PS_CTRL_CODE_SHIFT = 1;
  localparam int unsigned ALF_PS_CTRL_CODE_MASK = 32'h0000_0006;
  localparam int unsigned ALF_PS_CTRL_EXT_SCALE_SHIFT = 4;
  localparam int unsigned ALF_PS_CTRL_EXT_SCALE_MASK = 32'h0000_00F0;
  localparam int unsigned ALF_PS_CTRL_CRC_LEN_SHIFT = 8;
  localparam int unsigned ALF_PS_CTRL_CRC_LEN_MASK = 32'h0000_1F00;
  localparam int unsigned ALF_PS_PERM_MASK = 32'h0000_1FFF;
  localparam int unsigned ALF_PS_CRC_POLY_MASK = 32'h00FF_FFFF;
  localparam int unsigned ALF_PS_MASK_DATA_SHIFT = 0;
  localparam int unsigned ALF_PS_MASK_DATA_MASK = 32'h0000_FFFF;
  localparam int unsigned ALF_PS_MASK_PARITY_SHIFT = 16;
  localparam int unsigned ALF_PS_MASK_PARITY_MASK = 32'hFFFF_0000;
  localparam int unsigned ALF_PS_PER_MASK = 32'h0000_001F;
  localparam int unsigned ALF_PS_PER_REP_SHIFT = 8;
  localparam int unsigned ALF_PS_PER_REP_MASK = 32'h0000_0300;

  // Descriptor layout
  localparam int unsigned ALF_DESC_BYTES = 64;
  localparam int unsigned ALF_DESC_TAG = 'h00;
  localparam int unsigned ALF_DESC_CTRL = 'h04;
  localparam int unsigned ALF_DESC_BLOCK = 'h08;
  localparam int unsigned ALF_DESC_OUT_ADDR = 'h10;
  localparam int unsigned ALF_DESC_HARQ_SRC = 'h18;
  localparam int unsigned ALF_DESC_HARQ_DST = 'h20;
  localparam int unsigned ALF_DESC_OP_SHIFT = 0;
  localparam int unsigned ALF_DESC_OP_MASK = 32'h0000_000F;
  localparam int unsigned ALF_DESC_PSET_SHIFT = 4;
  localparam int unsigned ALF_DESC_PSET_MASK = 32'h0000_00F0;
  localparam int unsigned ALF_DESC_RATE_SHIFT = 8;
  localparam int unsigned ALF_DESC_RATE_MASK = 32'h0000_0700;
  localparam int unsigned ALF_DESC_MAX_ITER_SHIFT = 12;
  localparam int unsigned ALF_DESC_MAX_ITER_MASK = 32'h0001_F000;
  localparam int unsigned ALF_DESC_ET = 32'h0002_0000;
  localparam int unsigned ALF_DESC_HARQ_COMBINE = 32'h0004_0000;
  localparam int unsigned ALF_DESC_HARQ_STORE = 32'h0008_0000;
  localparam int unsigned ALF_DESC_HARQ_FMT = 32'h0010_0000;
  localparam int unsigned ALF_DESC_CTRL_RSVD_MASK = 32'hFFE0_0800;
  localparam int unsigned ALF_DESC_K_SHIFT = 0;
  localparam int unsigned ALF_DESC_K_MASK = 32'h0000_FFFF;
  localparam int unsigned ALF_DESC_LLR_SCALE_SHIFT = 16;
  localparam int unsigned ALF_DESC_LLR_SCALE_MASK = 32'h00FF_0000;
  localparam int unsigned ALF_DESC_BLOCK_RSVD_MASK = 32'hFF00_0000;
  localparam int unsigned ALF_OP_DECODE = 1;
  localparam int unsigned ALF_OP_ENCODE = 2;

  // Completion layout
  localparam int unsigned ALF_CPL_BYTES = 64;
  localparam int unsigned ALF_HDR_BYTES = 64;
  localparam int unsigned ALF_CPL_TAG = 'h00;
  localparam int unsigned ALF_CPL_STATUS_WORD = 'h04;
  localparam int unsigned ALF_CPL_COUNTS = 'h08;
  localparam int unsigned ALF_CPL_BLOCK = 'h0C;
  localparam int unsigned ALF_CPL_STATUS_SHIFT = 0;
  localparam int unsigned ALF_CPL_STATUS_MASK = 32'h0000_00FF;
  localparam int unsigned ALF_CPL_ITERATIONS_SHIFT = 8;
  localparam int unsigned ALF_CPL_ITERATIONS_MASK = 32'h0000_1F00;
  localparam int unsigned ALF_CPL_QUEUE_SHIFT = 14;
  localparam int unsigned ALF_CPL_QUEUE_MASK = 32'h0000_C000;
  localparam int unsigned ALF_CPL_DESC_INDEX_SHIFT = 16;
  localparam int unsigned ALF_CPL_DESC_INDEX_MASK = 32'hFFFF_0000;
  localparam int unsigned ALF_CPL_CLIP_COUNT_SHIFT = 0;
  localparam int unsigned ALF_CPL_CLIP_COUNT_MASK = 32'h0000_FFFF;
  localparam int unsigned ALF_CPL_NONZERO_COUNT_SHIFT = 16;
  localparam int unsigned ALF_CPL_NONZERO_COUNT_MASK = 32'hFFFF_0000;
  localparam int unsigned ALF_CPL_K_SHIFT = 0;
  localparam int unsigned ALF_CPL_K_MASK = 32'h0000_FFFF;
  localparam int unsigned ALF_OUT_HD_OFFSET = 'h40;
  localparam int unsigned ALF_HARQ_HDR_COUNT_WORD = 'h08;
  localparam int unsigned ALF_HARQ_HDR_COUNT_SHIFT = 0;
  localparam int unsigned ALF_HARQ_HDR_COUNT_MASK = 32'h0000_00FF;
  localparam int unsigned ALF_HARQ_HDR_FORMAT_SHIFT = 16;
  localparam int unsigned ALF_HARQ_HDR_FORMAT_MASK = 32'h0003_0000;
  localparam int unsigned ALF_HARQ_HDR_CODE_SHIFT = 18;
  localparam int unsigned ALF_HARQ_HDR_CODE_MASK = 32'h000C_0000;
  localparam int unsigned ALF_CODE_BINARY = 0;
  localparam int unsigned ALF_CODE_DUO = 1;
  localparam int unsigned ALF_HARQ_FMT_SUMS = 0;
  localparam int unsigned ALF_HARQ_FMT_CODES = 1;

  // Status codes
  localparam int unsigned ALF_ST_OK = 0;
  localparam int unsigned ALF_ST_CRC_FAIL = 1;
  localparam int unsigned ALF_ST_NO_CRC = 2;
  localparam int unsigned ALF_ST_DESC_INVALID = 3;
  localparam int unsigned ALF_ST_PSET_INVALID = 4;
  localparam int unsigned ALF_ST_K_INVALID = 5;
  localparam int unsigned ALF_ST_INPUT_LABEL = 6;
  localparam int unsigned ALF_ST_INPUT_SHORT = 7;
  localparam int unsigned ALF_ST_INPUT_LONG = 8;
  localparam int unsigned ALF_ST_INPUT_TIMEOUT = 9;
  localparam int unsigned ALF_ST_HARQ_MISMATCH = 10;
  localparam int unsigned ALF_ST_ILV_COLLISION = 11;
  localparam int unsigned ALF_ST_BUS_ERROR = 12;

  // Check word and master IDs
  localparam int unsigned ALF_CHECK_SALT = 'h5A;
  localparam int unsigned ALF_CHECK_FOLD_MASK = 'h00FF;
  localparam int unsigned ALF_CHECK_EPOCH_SHIFT = 8;
  localparam int unsigned ALF_CHECK_EPOCH_MASK = 'hFF00;
  localparam int unsigned ALF_TUSER_ID_MASK = 'h0000FF;
  localparam int unsigned ALF_TUSER_CHECK_SHIFT = 8;
  localparam int unsigned ALF_TUSER_CHECK_MASK = 'hFFFF00;
  localparam int unsigned ALF_AXI_ID_DESC = 0;
  localparam int unsigned ALF_AXI_ID_CPL = 1;
  localparam int unsigned ALF_AXI_ID_HARQ_RD = 8;
  localparam int unsigned ALF_AXI_ID_HARQ_WR = 9;

  // Indexed offsets
  function automatic int unsigned alf_q_reg(int unsigned q, int unsigned r);
    return 'h100 + ALF_Q_STRIDE * q + r;
  endfunction

  function automatic int unsigned alf_ps_reg(int unsigned n, int unsigned r);
    return 'h1000 + ALF_PS_STRIDE * n + r;
  endfunction

  function automatic int unsigned alf_ps_s(int unsigned l);
    return 'h08 + 4 * l;
  endfunction

  function automatic int unsigned alf_ps_mask(int unsigned r);
    return 'h40 + 8 * r;
  endfunction

  function automatic int unsigned alf_ps_per(int unsigned r);
    return 'h44 + 8 * r;
  endfunction

  function automatic int unsigned alf_stat_reg(int unsigned q, int unsigned r);
    return 'h200 + ALF_STAT_STRIDE * q + r;
  endfunction

  function automatic int unsigned alf_irq_cpl(int unsigned q);
    return 32'(1) << (ALF_IRQ_CPL_SHIFT + q);
  endfunction

  function automatic int unsigned alf_irq_err(int unsigned q);
    return 32'(1) << (ALF_IRQ_ERR_SHIFT + q);
  endfunction

  function automatic int unsigned alf_axi_id_out(int unsigned e);
    return 2 + e;
  endfunction

  // Header values, read through the C header
  import "DPI-C" function longint alf_regs_c_value(
    input string name,
    input int    arg
  );

  typedef struct {
    string  name;
    int     arg;
    longint value;
  } entry_t;

  // Compare the mirror with the C header
  function automatic int alf_regs_check();
    int mismatches;
    longint c_value;
    longint sv_value;
    string name;
    entry_t entries[$];
    entries.push_back('{"ALF_NUM_QUEUES", 0, ALF_NUM_QUEUES});
    entries.push_back('{"ALF_NUM_PSETS", 0, ALF_NUM_PSETS});
    entries.push_back('{"ALF_NUM_RATES", 0, ALF_NUM_RATES});
    entries.push_back('{"ALF_RING_LOG2_MIN", 0, ALF_RING_LOG2_MIN});
    entries.push_back('{"ALF_RING_LOG2_MAX", 0, ALF_RING_LOG2_MAX});
    entries.push_back('{"ALF_ID_VALUE", 0, ALF_ID_VALUE});
    entries.push_back('{"ALF_REG_ID", 0, ALF_REG_ID});
    entries.push_back('{"ALF_REG_CONFIG", 0, ALF_REG_CONFIG});
    entries.push_back('{"ALF_REG_IRQ_STATUS", 0, ALF_REG_IRQ_STATUS});
    entries.push_back('{"ALF_REG_IRQ_ENABLE", 0, ALF_REG_IRQ_ENABLE});
    entries.push_back('{"ALF_REG_LEAD_TIME", 0, ALF_REG_LEAD_TIME});
    entries.push_back('{"ALF_REG_INPUT_TIMEOUT", 0, ALF_REG_INPUT_TIMEOUT});
    entries.push_back('{"ALF_REG_EPOCH", 0, ALF_REG_EPOCH});
    entries.push_back('{"ALF_REG_DROP_COUNT_LO", 0, ALF_REG_DROP_COUNT_LO});
    entries.push_back('{"ALF_REG_DROP_COUNT_HI", 0, ALF_REG_DROP_COUNT_HI});
    entries.push_back('{"ALF_CONFIG_ENGINES_SHIFT", 0, ALF_CONFIG_ENGINES_SHIFT});
    entries.push_back('{"ALF_CONFIG_ENGINES_MASK", 0, ALF_CONFIG_ENGINES_MASK});
    entries.push_back('{"ALF_CONFIG_LANES_SHIFT", 0, ALF_CONFIG_LANES_SHIFT});
    entries.push_back('{"ALF_CONFIG_LANES_MASK", 0, ALF_CONFIG_LANES_MASK});
    entries.push_back('{"ALF_CONFIG_K_MAX_SHIFT", 0, ALF_CONFIG_K_MAX_SHIFT});
    entries.push_back('{"ALF_CONFIG_K_MAX_MASK", 0, ALF_CONFIG_K_MAX_MASK});
    entries.push_back('{"ALF_IRQ_CPL_SHIFT", 0, ALF_IRQ_CPL_SHIFT});
    entries.push_back('{"ALF_IRQ_CPL_MASK", 0, ALF_IRQ_CPL_MASK});
    entries.push_back('{"ALF_IRQ_ERR_SHIFT", 0, ALF_IRQ_ERR_SHIFT});
    entries.push_back('{"ALF_IRQ_ERR_MASK", 0, ALF_IRQ_ERR_MASK});
    entries.push_back('{"ALF_LEAD_TIME_MASK", 0, ALF_LEAD_TIME_MASK});
    entries.push_back('{"ALF_LEAD_TIME_RESET", 0, ALF_LEAD_TIME_RESET});
    entries.push_back('{"ALF_INPUT_TIMEOUT_MASK", 0, ALF_INPUT_TIMEOUT_MASK});
    entries.push_back('{"ALF_INPUT_TIMEOUT_RESET", 0, ALF_INPUT_TIMEOUT_RESET});
    entries.push_back('{"ALF_EPOCH_MASK", 0, ALF_EPOCH_MASK});
    entries.push_back('{"ALF_Q_STRIDE", 0, ALF_Q_STRIDE});
    entries.push_back('{"ALF_Q_DQ_BASE_LO", 0, ALF_Q_DQ_BASE_LO});
    entries.push_back('{"ALF_Q_DQ_BASE_HI", 0, ALF_Q_DQ_BASE_HI});
    entries.push_back('{"ALF_Q_DQ_SIZE", 0, ALF_Q_DQ_SIZE});
    entries.push_back('{"ALF_Q_DQ_PROD", 0, ALF_Q_DQ_PROD});
    entries.push_back('{"ALF_Q_DQ_CONS", 0, ALF_Q_DQ_CONS});
    entries.push_back('{"ALF_Q_CQ_BASE_LO", 0, ALF_Q_CQ_BASE_LO});
    entries.push_back('{"ALF_Q_CQ_BASE_HI", 0, ALF_Q_CQ_BASE_HI});
    entries.push_back('{"ALF_Q_CQ_SIZE", 0, ALF_Q_CQ_SIZE});
    entries.push_back('{"ALF_Q_CQ_PROD", 0, ALF_Q_CQ_PROD});
    entries.push_back('{"ALF_Q_CQ_CONS", 0, ALF_Q_CQ_CONS});
    entries.push_back('{"ALF_Q_CTRL", 0, ALF_Q_CTRL});
    entries.push_back('{"ALF_Q_STATUS", 0, ALF_Q_STATUS});
    entries.push_back('{"ALF_Q_BASE_LO_MASK", 0, ALF_Q_BASE_LO_MASK});
    entries.push_back('{"ALF_Q_SIZE_MASK", 0, ALF_Q_SIZE_MASK});
    entries.push_back('{"ALF_Q_INDEX_MASK", 0, ALF_Q_INDEX_MASK});
    entries.push_back('{"ALF_Q_CTRL_ENABLE", 0, ALF_Q_CTRL_ENABLE});
    entries.push_back('{"ALF_Q_STATUS_BUSY", 0, ALF_Q_STATUS_BUSY});
    entries.push_back('{"ALF_STAT_STRIDE", 0, ALF_STAT_STRIDE});
    entries.push_back('{"ALF_STAT_BLOCKS", 0, ALF_STAT_BLOCKS});
    entries.push_back('{"ALF_STAT_CRC_FAIL", 0, ALF_STAT_CRC_FAIL});
    entries.push_back('{"ALF_STAT_CLIPPED", 0, ALF_STAT_CLIPPED});
    entries.push_back('{"ALF_STAT_ENC_BLOCKS", 0, ALF_STAT_ENC_BLOCKS});
    entries.push_back('{"ALF_STAT_DEC_ERRORS", 0, ALF_STAT_DEC_ERRORS});
    entries.push_back('{"ALF_STAT_ENC_ERRORS", 0, ALF_STAT_ENC_ERRORS});
    entries.push_back('{"ALF_STAT_LAST_ERROR", 0, ALF_STAT_LAST_ERROR});
    entries.push_back('{"ALF_STAT_LO", 0, ALF_STAT_LO});
    entries.push_back('{"ALF_STAT_HI", 0, ALF_STAT_HI});
    entries.push_back('{"ALF_STAT_LAST_ERROR_DEC_SHIFT", 0, ALF_STAT_LAST_ERROR_DEC_SHIFT});
    entries.push_back('{"ALF_STAT_LAST_ERROR_DEC_MASK", 0, ALF_STAT_LAST_ERROR_DEC_MASK});
    entries.push_back('{"ALF_STAT_LAST_ERROR_ENC_SHIFT", 0, ALF_STAT_LAST_ERROR_ENC_SHIFT});
    entries.push_back('{"ALF_STAT_LAST_ERROR_ENC_MASK", 0, ALF_STAT_LAST_ERROR_ENC_MASK});
    entries.push_back('{"ALF_PS_STRIDE", 0, ALF_PS_STRIDE});
    entries.push_back('{"ALF_PS_CTRL", 0, ALF_PS_CTRL});
    entries.push_back('{"ALF_PS_P", 0, ALF_PS_P});
    entries.push_back('{"ALF_PS_CRC", 0, ALF_PS_CRC});
    entries.push_back('{"ALF_PS_CTRL_VALID", 0, ALF_PS_CTRL_VALID});
    entries.push_back('{"ALF_PS_CTRL_CODE_SHIFT", 0, ALF_PS_CTRL_CODE_SHIFT});
    entries.push_back('{"ALF_PS_CTRL_CODE_MASK", 0, ALF_PS_CTRL_CODE_MASK});
    entries.push_back('{"ALF_PS_CTRL_EXT_SCALE_SHIFT", 0, ALF_PS_CTRL_EXT_SCALE_SHIFT});
    entries.push_back('{"ALF_PS_CTRL_EXT_SCALE_MASK", 0, ALF_PS_CTRL_EXT_SCALE_MASK});
    entries.push_back('{"ALF_PS_CTRL_CRC_LEN_SHIFT", 0, ALF_PS_CTRL_CRC_LEN_SHIFT});
    entries.push_back('{"ALF_PS_CTRL_CRC_LEN_MASK", 0, ALF_PS_CTRL_CRC_LEN_MASK});
    entries.push_back('{"ALF_PS_PERM_MASK", 0, ALF_PS_PERM_MASK});
    entries.push_back('{"ALF_PS_CRC_POLY_MASK", 0, ALF_PS_CRC_POLY_MASK});
    entries.push_back('{"ALF_PS_MASK_DATA_SHIFT", 0, ALF_PS_MASK_DATA_SHIFT});
    entries.push_back('{"ALF_PS_MASK_DATA_MASK", 0, ALF_PS_MASK_DATA_MASK});
    entries.push_back('{"ALF_PS_MASK_PARITY_SHIFT", 0, ALF_PS_MASK_PARITY_SHIFT});
    entries.push_back('{"ALF_PS_MASK_PARITY_MASK", 0, ALF_PS_MASK_PARITY_MASK});
    entries.push_back('{"ALF_PS_PER_MASK", 0, ALF_PS_PER_MASK});
    entries.push_back('{"ALF_PS_PER_REP_SHIFT", 0, ALF_PS_PER_REP_SHIFT});
    entries.push_back('{"ALF_PS_PER_REP_MASK", 0, ALF_PS_PER_REP_MASK});
    entries.push_back('{"ALF_DESC_BYTES", 0, ALF_DESC_BYTES});
    entries.push_back('{"ALF_DESC_TAG", 0, ALF_DESC_TAG});
    entries.push_back('{"ALF_DESC_CTRL", 0, ALF_DESC_CTRL});
    entries.push_back('{"ALF_DESC_BLOCK", 0, ALF_DESC_BLOCK});
    entries.push_back('{"ALF_DESC_OUT_ADDR", 0, ALF_DESC_OUT_ADDR});
    entries.push_back('{"ALF_DESC_HARQ_SRC", 0, ALF_DESC_HARQ_SRC});
    entries.push_back('{"ALF_DESC_HARQ_DST", 0, ALF_DESC_HARQ_DST});
    entries.push_back('{"ALF_DESC_OP_SHIFT", 0, ALF_DESC_OP_SHIFT});
    entries.push_back('{"ALF_DESC_OP_MASK", 0, ALF_DESC_OP_MASK});
    entries.push_back('{"ALF_DESC_PSET_SHIFT", 0, ALF_DESC_PSET_SHIFT});
    entries.push_back('{"ALF_DESC_PSET_MASK", 0, ALF_DESC_PSET_MASK});
    entries.push_back('{"ALF_DESC_RATE_SHIFT", 0, ALF_DESC_RATE_SHIFT});
    entries.push_back('{"ALF_DESC_RATE_MASK", 0, ALF_DESC_RATE_MASK});
    entries.push_back('{"ALF_DESC_MAX_ITER_SHIFT", 0, ALF_DESC_MAX_ITER_SHIFT});
    entries.push_back('{"ALF_DESC_MAX_ITER_MASK", 0, ALF_DESC_MAX_ITER_MASK});
    entries.push_back('{"ALF_DESC_ET", 0, ALF_DESC_ET});
    entries.push_back('{"ALF_DESC_HARQ_COMBINE", 0, ALF_DESC_HARQ_COMBINE});
    entries.push_back('{"ALF_DESC_HARQ_STORE", 0, ALF_DESC_HARQ_STORE});
    entries.push_back('{"ALF_DESC_HARQ_FMT", 0, ALF_DESC_HARQ_FMT});
    entries.push_back('{"ALF_DESC_CTRL_RSVD_MASK", 0, ALF_DESC_CTRL_RSVD_MASK});
    entries.push_back('{"ALF_DESC_K_SHIFT", 0, ALF_DESC_K_SHIFT});
    entries.push_back('{"ALF_DESC_K_MASK", 0, ALF_DESC_K_MASK});
    entries.push_back('{"ALF_DESC_LLR_SCALE_SHIFT", 0, ALF_DESC_LLR_SCALE_SHIFT});
    entries.push_back('{"ALF_DESC_LLR_SCALE_MASK", 0, ALF_DESC_LLR_SCALE_MASK});
    entries.push_back('{"ALF_DESC_BLOCK_RSVD_MASK", 0, ALF_DESC_BLOCK_RSVD_MASK});
    entries.push_back('{"ALF_OP_DECODE", 0, ALF_OP_DECODE});
    entries.push_back('{"ALF_OP_ENCODE", 0, ALF_OP_ENCODE});
    entries.push_back('{"ALF_CPL_BYTES", 0, ALF_CPL_BYTES});
    entries.push_back('{"ALF_HDR_BYTES", 0, ALF_HDR_BYTES});
    entries.push_back('{"ALF_CPL_TAG", 0, ALF_CPL_TAG});
    entries.push_back('{"ALF_CPL_STATUS_WORD", 0, ALF_CPL_STATUS_WORD});
    entries.push_back('{"ALF_CPL_COUNTS", 0, ALF_CPL_COUNTS});
    entries.push_back('{"ALF_CPL_BLOCK", 0, ALF_CPL_BLOCK});
    entries.push_back('{"ALF_CPL_STATUS_SHIFT", 0, ALF_CPL_STATUS_SHIFT});
    entries.push_back('{"ALF_CPL_STATUS_MASK", 0, ALF_CPL_STATUS_MASK});
    entries.push_back('{"ALF_CPL_ITERATIONS_SHIFT", 0, ALF_CPL_ITERATIONS_SHIFT});
    entries.push_back('{"ALF_CPL_ITERATIONS_MASK", 0, ALF_CPL_ITERATIONS_MASK});
    entries.push_back('{"ALF_CPL_QUEUE_SHIFT", 0, ALF_CPL_QUEUE_SHIFT});
    entries.push_back('{"ALF_CPL_QUEUE_MASK", 0, ALF_CPL_QUEUE_MASK});
    entries.push_back('{"ALF_CPL_DESC_INDEX_SHIFT", 0, ALF_CPL_DESC_INDEX_SHIFT});
    entries.push_back('{"ALF_CPL_DESC_INDEX_MASK", 0, ALF_CPL_DESC_INDEX_MASK});
    entries.push_back('{"ALF_CPL_CLIP_COUNT_SHIFT", 0, ALF_CPL_CLIP_COUNT_SHIFT});
    entries.push_back('{"ALF_CPL_CLIP_COUNT_MASK", 0, ALF_CPL_CLIP_COUNT_MASK});
    entries.push_back('{"ALF_CPL_NONZERO_COUNT_SHIFT", 0, ALF_CPL_NONZERO_COUNT_SHIFT});
    entries.push_back('{"ALF_CPL_NONZERO_COUNT_MASK", 0, ALF_CPL_NONZERO_COUNT_MASK});
    entries.push_back('{"ALF_CPL_K_SHIFT", 0, ALF_CPL_K_SHIFT});
    entries.push_back('{"ALF_CPL_K_MASK", 0, ALF_CPL_K_MASK});
    entries.push_back('{"ALF_OUT_HD_OFFSET", 0, ALF_OUT_HD_OFFSET});
    entries.push_back('{"ALF_HARQ_HDR_COUNT_WORD", 0, ALF_HARQ_HDR_COUNT_WORD});
    entries.push_back('{"ALF_HARQ_HDR_COUNT_SHIFT", 0, ALF_HARQ_HDR_COUNT_SHIFT});
    entries.push_back('{"ALF_HARQ_HDR_COUNT_MASK", 0, ALF_HARQ_HDR_COUNT_MASK});
    entries.push_back('{"ALF_HARQ_HDR_FORMAT_SHIFT", 0, ALF_HARQ_HDR_FORMAT_SHIFT});
    entries.push_back('{"ALF_HARQ_HDR_FORMAT_MASK", 0, ALF_HARQ_HDR_FORMAT_MASK});
    entries.push_back('{"ALF_HARQ_HDR_CODE_SHIFT", 0, ALF_HARQ_HDR_CODE_SHIFT});
    entries.push_back('{"ALF_HARQ_HDR_CODE_MASK", 0, ALF_HARQ_HDR_CODE_MASK});
    entries.push_back('{"ALF_CODE_BINARY", 0, ALF_CODE_BINARY});
    entries.push_back('{"ALF_CODE_DUO", 0, ALF_CODE_DUO});
    entries.push_back('{"ALF_HARQ_FMT_SUMS", 0, ALF_HARQ_FMT_SUMS});
    entries.push_back('{"ALF_HARQ_FMT_CODES", 0, ALF_HARQ_FMT_CODES});
    entries.push_back('{"ALF_ST_OK", 0, ALF_ST_OK});
    entries.push_back('{"ALF_ST_CRC_FAIL", 0, ALF_ST_CRC_FAIL});
    entries.push_back('{"ALF_ST_NO_CRC", 0, ALF_ST_NO_CRC});
    entries.push_back('{"ALF_ST_DESC_INVALID", 0, ALF_ST_DESC_INVALID});
    entries.push_back('{"ALF_ST_PSET_INVALID", 0, ALF_ST_PSET_INVALID});
    entries.push_back('{"ALF_ST_K_INVALID", 0, ALF_ST_K_INVALID});
    entries.push_back('{"ALF_ST_INPUT_LABEL", 0, ALF_ST_INPUT_LABEL});
    entries.push_back('{"ALF_ST_INPUT_SHORT", 0, ALF_ST_INPUT_SHORT});
    entries.push_back('{"ALF_ST_INPUT_LONG", 0, ALF_ST_INPUT_LONG});
    entries.push_back('{"ALF_ST_INPUT_TIMEOUT", 0, ALF_ST_INPUT_TIMEOUT});
    entries.push_back('{"ALF_ST_HARQ_MISMATCH", 0, ALF_ST_HARQ_MISMATCH});
    entries.push_back('{"ALF_ST_ILV_COLLISION", 0, ALF_ST_ILV_COLLISION});
    entries.push_back('{"ALF_ST_BUS_ERROR", 0, ALF_ST_BUS_ERROR});
    entries.push_back('{"ALF_CHECK_SALT", 0, ALF_CHECK_SALT});
    entries.push_back('{"ALF_CHECK_FOLD_MASK", 0, ALF_CHECK_FOLD_MASK});
    entries.push_back('{"ALF_CHECK_EPOCH_SHIFT", 0, ALF_CHECK_EPOCH_SHIFT});
    entries.push_back('{"ALF_CHECK_EPOCH_MASK", 0, ALF_CHECK_EPOCH_MASK});
    entries.push_back('{"ALF_TUSER_ID_MASK", 0, ALF_TUSER_ID_MASK});
    entries.push_back('{"ALF_TUSER_CHECK_SHIFT", 0, ALF_TUSER_CHECK_SHIFT});
    entries.push_back('{"ALF_TUSER_CHECK_MASK", 0, ALF_TUSER_CHECK_MASK});
    entries.push_back('{"ALF_AXI_ID_DESC", 0, ALF_AXI_ID_DESC});
    entries.push_back('{"ALF_AXI_ID_CPL", 0, ALF_AXI_ID_CPL});
    entries.push_back('{"ALF_AXI_ID_HARQ_RD", 0, ALF_AXI_ID_HARQ_RD});
    entries.push_back('{"ALF_AXI_ID_HARQ_WR", 0, ALF_AXI_ID_HARQ_WR});
    for (int unsigned i = 0; i < 4; i++) begin
      entries.push_back('{"ALF_Q_BASE", int'(i), alf_q_reg(i, 0)});
      entries.push_back('{"ALF_STAT_BASE", int'(i), alf_stat_reg(i, 0)});
      entries.push_back('{"ALF_IRQ_CPL", int'(i), alf_irq_cpl(i)});
      entries.push_back('{"ALF_IRQ_ERR", int'(i), alf_irq_err(i)});
      entries.push_back('{"ALF_AXI_ID_OUT", int'(i), alf_axi_id_out(i)});
      entries.push_back('{"ALF_PS_S", int'(i), alf_ps_s(i)});
    end
    for (int unsigned i = 0; i < 16; i++)
    entries.push_back('{"ALF_PS_BASE", int'(i), alf_ps_reg(i, 0)});
    for (int unsigned i = 0; i < 8; i++) begin
      entries.push_back('{"ALF_PS_MASK", int'(i), alf_ps_mask(i)});
      entries.push_back('{"ALF_PS_PER", int'(i), alf_ps_per(i)});
    end
    entries.push_back('{"sizeof_desc", 0, ALF_DESC_BYTES});
    entries.push_back('{"sizeof_cpl", 0, ALF_CPL_BYTES});
    entries.push_back('{"offsetof_desc_out_addr", 0, ALF_DESC_OUT_ADDR});
    entries.push_back('{"offsetof_desc_harq_src", 0, ALF_DESC_HARQ_SRC});
    entries.push_back('{"offsetof_desc_harq_dst", 0, ALF_DESC_HARQ_DST});
    entries.push_back('{"offsetof_desc_block", 0, ALF_DESC_BLOCK});
    entries.push_back('{"offsetof_cpl_counts", 0, ALF_CPL_COUNTS});
    entries.push_back('{"offsetof_cpl_block", 0, ALF_CPL_BLOCK});

    mismatches = 0;
    foreach (entries[i]) begin
      name = entries[i].name;
      sv_value = entries[i].value;
      c_value = alf_regs_c_value(name, entries[i].arg);
      if (c_value != sv_value) begin
        $display("[regs] %s(%0d): header 0x%0h, mirror 0x%0h", name, entries[i].arg, c_value,
                 sv_value);
        mismatches++;
      end
    end
    $display("[regs] %0d header constants compared, %0d mismatches", entries.size(), mismatches);
    return mismatches;
  endfunction

endpackage
