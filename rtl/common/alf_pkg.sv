// Allegheny-FEC shared definitions

package alf_pkg;

  // Configuration
  typedef struct packed {
    int unsigned num_engines;
    int unsigned num_lanes;
    int unsigned k_max;
    int unsigned radix;
  } alf_cfg_t;

  localparam alf_cfg_t ALF_CFG_SHIP = '{num_engines: 4, num_lanes: 32, k_max: 8192, radix: 4};
  localparam alf_cfg_t ALF_CFG_SMALL = '{num_engines: 1, num_lanes: 4, k_max: 8192, radix: 4};

  // Fixed sizes
  localparam int NUM_QUEUES = 4;
  localparam int NUM_PSETS = 16;
  localparam int NUM_RATES = 8;
  localparam int ROB_DEPTH = 16;
  localparam int PREFETCH_DEPTH = 4;
  localparam int MAX_ITER = 16;
  localparam int K_MIN = 128;
  localparam int K_W = 14;
  localparam int P_W = 13;
  localparam int CRC_MAX = 24;
  localparam int PERIOD_MAX = 16;
  localparam int LLR_PER_BEAT = 64;
  localparam int POS_PER_GROUP = 64;
  localparam int CH_W = 6;
  localparam int LLR_IN_W = 8;
  localparam int EXT_W = 8;
  localparam int LU_W = 9;
  localparam int SM_W = 12;
  localparam int NUM_STATES = 8;
  localparam int POS_W = 3 * CH_W;
  localparam int STEP_W = 2 * POS_W;
  localparam int AXI_ADDR_W = 64;
  localparam int AXI_DATA_W = 512;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int REQ_ID_W = 8;
  localparam int REQ_NUM_W = 2 * REQ_ID_W;
  localparam int EPOCH_W = 8;
  localparam int REQ_CHECK_W = EPOCH_W + REQ_ID_W;
  localparam int REQ_USER_W = REQ_ID_W + REQ_CHECK_W;
  localparam logic [REQ_ID_W-1:0] CHECK_SALT = 8'h5A;
  localparam int TAG_W = 32;
  localparam int COUNT_W = 16;
  localparam int TIME_W = 16;
  localparam int HALF_LAT = 24;
  localparam int LANE_MET_LAT = 2;
  localparam int LANE_EXT_LAT = 11;
  localparam int AGEN_LAT = 1;
  localparam int BANK_NET_LAT = 1;
  localparam int BLOCK_OVH = 40;
  localparam int DESC_BYTES = 64;
  localparam int CPL_BYTES = 64;
  localparam int HDR_BYTES = 64;
  localparam int RING_LOG2_MIN = 2;
  localparam int RING_LOG2_MAX = 12;
  localparam int RING_IDX_W = 16;
  localparam int MAX_BEATS_W = 9;
  localparam int HARQ_CNT_W = 8;
  localparam int HARQ_W = 8;
  localparam int HARQ_MAX = 127;
  localparam int HARQ_CODE_W = 4;
  localparam int HARQ_MAG_W = 7;
  localparam int HARQ_LEVELS_N = 8;
  localparam int BIT_BEAT_W = 64;
  localparam int COD_BEAT_W = 128;
  localparam int CODE_W = 2;
  localparam int JOB_WIN_W = 7;
  localparam int SYM_N = 3;
  localparam int EXT_ELEM_W = 12;

  // Trellis steps of one recursion step: a pair (two steps, or one duo-binary couple), a triple or
  // a single. Lane ports carry STEP_N values per recursion, index 0 the lowest offset.
  localparam int STEP_N = 3;
  typedef enum logic [1:0] {
    STEP_PAIR   = 2'd0,
    STEP_TRIPLE = 2'd1,
    STEP_SINGLE = 2'd2
  } step_kind_e;

  // Constituent codes of a parameter set
  localparam logic [CODE_W-1:0] CODE_BINARY = 2'd0;
  localparam logic [CODE_W-1:0] CODE_DUO = 2'd1;

  // HARQ buffer formats, and the levels of a 4-bit code with L(0) in the low bits
  localparam logic HARQ_FMT_SUMS = 1'b0;
  localparam logic HARQ_FMT_CODES = 1'b1;
  localparam logic [HARQ_LEVELS_N-1:0][HARQ_MAG_W-1:0] HARQ_LEVELS = {
    7'd56, 7'd40, 7'd24, 7'd16, 7'd8, 7'd4, 7'd2, 7'd0
  };

  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int ROB_W = $clog2(ROB_DEPTH);
  localparam int PSET_W = $clog2(NUM_PSETS);
  localparam int RATE_W = $clog2(NUM_RATES);
  localparam int ITER_W = 5;

  localparam logic [AXIL_DATA_W-1:0] ALF_ID_VALUE = 32'h414C_4631;
  localparam logic [15:0] LEAD_TIME_RESET = 16'd1632;
  localparam logic [23:0] INPUT_TIMEOUT_RESET = 24'd2048;

  // Completion status codes
  typedef enum logic [7:0] {
    ST_OK            = 8'd0,
    ST_CRC_FAIL      = 8'd1,
    ST_NO_CRC        = 8'd2,
    ST_DESC_INVALID  = 8'd3,
    ST_PSET_INVALID  = 8'd4,
    ST_K_INVALID     = 8'd5,
    ST_INPUT_LABEL   = 8'd6,
    ST_INPUT_SHORT   = 8'd7,
    ST_INPUT_LONG    = 8'd8,
    ST_INPUT_TIMEOUT = 8'd9,
    ST_HARQ_MISMATCH = 8'd10,
    ST_ILV_COLLISION = 8'd11,
    ST_BUS_ERROR     = 8'd12
  } alf_status_e;

  typedef enum logic [3:0] {
    OP_DECODE = 4'd1,
    OP_ENCODE = 4'd2
  } alf_op_e;

  // Descriptor as read from the ring, one 512-bit beat, byte 0 in bits 7:0
  typedef struct packed {
    logic [191:0] reserved_hi;     // bytes 0x28-0x3F
    logic [63:0]  harq_dst_addr;   // bytes 0x20-0x27
    logic [63:0]  harq_src_addr;   // bytes 0x18-0x1F
    logic [63:0]  out_addr;        // bytes 0x10-0x17
    logic [31:0]  reserved_0c;     // bytes 0x0C-0x0F
    logic [7:0]   reserved_0b;
    logic [7:0]   llr_scale;
    logic [15:0]  k;               // bytes 0x08-0x09
    logic [10:0]  reserved_04;
    logic         harq_fmt;
    logic         harq_store;
    logic         harq_combine;
    logic         et_en;
    logic [4:0]   max_iter;
    logic         reserved_04b;
    logic [2:0]   rate;
    logic [3:0]   pset;
    logic [3:0]   op;              // byte 0x04 bits 3:0
    logic [31:0]  tag;             // bytes 0x00-0x03
  } alf_desc_t;

  // One rate entry of a parameter set; rep_code is REP - 1, as in PS_PER
  typedef struct packed {
    logic [1:0]  rep_code;
    logic [15:0] data_mask;
    logic [15:0] parity_mask;
    logic [4:0]  period;
  } alf_rate_t;

  // Parameter set as held in the host registers
  typedef struct packed {
    logic                            valid;
    logic [CODE_W-1:0]               code;
    logic [3:0]                      ext_scale;
    logic [4:0]                      crc_len;
    logic [CRC_MAX-1:0]              crc_poly;
    logic [P_W-1:0]                  p;
    logic [3:0][P_W-1:0]             s;
    logic [NUM_RATES-1:0][38:0]      rates;
  } alf_pset_t;

  // Job context, built at check time and carried along the decode path
  typedef struct packed {
    logic [QUEUE_W-1:0]    qid;
    logic [ROB_W-1:0]      rob_idx;
    logic [RING_IDX_W-1:0] desc_index;
    logic [TAG_W-1:0]      tag;
    logic [1:0]            engine;
    logic [PSET_W-1:0]     pset;
    logic [K_W-1:0]        k;
    logic [CODE_W-1:0]     code;
    logic [JOB_WIN_W-1:0]  windows;
    logic [K_W-1:0]        win_steps;
    logic [ITER_W-1:0]     max_iter;
    logic                  et_en;
    logic [7:0]            llr_scale;
    alf_rate_t             rate;
    logic [P_W-1:0]        p;
    logic [3:0][P_W-1:0]   s;
    logic [3:0]            ext_scale;
    logic [CRC_MAX-1:0]    crc_poly;
    logic [4:0]            crc_len;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic                  harq_combine;
    logic                  harq_store;
    logic                  harq_fmt;
    logic                  harq_src_fmt;
    logic [AXI_ADDR_W-1:0] harq_src_addr;
    logic [AXI_ADDR_W-1:0] harq_dst_addr;
    logic [HARQ_CNT_W-1:0] harq_count;
    logic [COUNT_W-1:0]    clip_count;
    logic [COUNT_W-1:0]    nonzero_count;
  } alf_job_t;

  // Completion record and output header, first 16 bytes (the rest is zero)
  typedef struct packed {
    logic [15:0]           reserved_w3;
    logic [15:0]           k;
    logic [15:0]           nonzero_count;
    logic [15:0]           clip_count;
    logic [RING_IDX_W-1:0] desc_index;
    logic [1:0]            qid;
    logic                  reserved_w1;
    logic [4:0]            iterations;
    logic [7:0]            status;
    logic [31:0]           tag;
  } alf_cpl_t;

  // HARQ buffer header, the first 64-byte beat of a buffer
  typedef struct packed {
    logic [427:0]            reserved_hi;   // byte 0x0A bits 7:4 to byte 0x3F
    logic [CODE_W-1:0]       code;          // byte 0x0A bits 3:2
    logic [1:0]              format;        // byte 0x0A bits 1:0
    logic [7:0]              reserved_09;
    logic [HARQ_CNT_W-1:0]   count;         // byte 0x08
    logic [11:0]             reserved_06;
    logic [PSET_W-1:0]       pset;          // byte 0x06 bits 3:0
    logic [15:0]             k;             // bytes 0x04-0x05
    logic [30:0]             reserved_00;
    logic                    valid;         // byte 0x00 bit 0
  } alf_harq_hdr_t;

  // Job report returned to the scheduler
  typedef struct packed {
    logic [QUEUE_W-1:0] qid;
    logic [ROB_W-1:0]   rob_idx;
    logic [1:0]         engine;
    logic               engine_valid;
    logic [7:0]         status;
    logic [ITER_W-1:0]  iterations;
    logic [COUNT_W-1:0] clip_count;
    logic [COUNT_W-1:0] nonzero_count;
  } alf_report_t;

  // Published completion, seen by statistics and interrupt logic
  typedef struct packed {
    logic [QUEUE_W-1:0] qid;
    logic               encode;
    logic [7:0]         status;
    logic [COUNT_W-1:0] clip_count;
  } alf_cpl_event_t;

  // LLR and bit stream input requests
  typedef struct packed {
    logic [REQ_ID_W-1:0]    id;
    logic [REQ_CHECK_W-1:0] check;
    logic [QUEUE_W-1:0]     qid;
    logic [TAG_W-1:0]       tag;
  } alf_in_req_t;

  // Mother-rate position group from rate recovery to the channel loader
  typedef struct packed {
    logic                              end_mark;
    logic                              fail;
    logic [7:0]                        status;  // input status of a failed end mark, else 0
    logic [POS_PER_GROUP-1:0][POS_W-1:0] pos;
    alf_job_t                          job;
  } alf_grp_t;

  // Decoder result from an engine to its output packer, sent ahead of the hard decisions
  typedef struct packed {
    alf_job_t          job;
    logic              decoded;
    logic [7:0]        status;
    logic [ITER_W-1:0] iterations;
  } alf_dec_res_t;

  // Hard-decision beat from an engine to its output packer
  typedef struct packed {
    logic [63:0] data;
    logic        last;
    logic [7:0]  status;
  } alf_hd_beat_t;

  // Internal memory requests, served by the AXI master
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [MAX_BEATS_W-1:0] beats;
  } alf_mem_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    logic                  err;
  } alf_mem_rd_rsp_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } alf_mem_wr_dat_t;

  typedef struct packed {
    logic err;
  } alf_mem_wr_rsp_t;

  // Ring configuration of one queue, from the host registers
  typedef struct packed {
    logic                  enable;
    logic [AXI_ADDR_W-1:0] dq_base;
    logic [3:0]            dq_log2;
    logic [RING_IDX_W-1:0] dq_prod;
    logic [AXI_ADDR_W-1:0] cq_base;
    logic [3:0]            cq_log2;
    logic [RING_IDX_W-1:0] cq_cons;
  } alf_queue_cfg_t;

  // Ring state of one queue, to the host registers
  typedef struct packed {
    logic [RING_IDX_W-1:0] dq_cons;
    logic [RING_IDX_W-1:0] cq_prod;
    logic                  busy;
  } alf_queue_sts_t;

  // Helpers
  function automatic int unsigned windows_of(int unsigned k, int unsigned lanes);
    int unsigned m;
    m = k / 32;
    if (m > lanes) m = lanes;
    return m;
  endfunction

  // A duo-binary block halves its window count where K/(2M) is not a multiple of 4. With M equal
  // to the lane count that is K not a multiple of 8 lanes.
  function automatic logic duo_halved(logic [K_W-1:0] k, int unsigned lanes);
    return k >= K_W'(32 * lanes) && (k & K_W'(8 * lanes - 1)) != '0;
  endfunction

  // Duo-binary K whose halved window count would overfill a window
  function automatic logic duo_k_invalid(logic [K_W-1:0] k, int unsigned lanes, int unsigned k_max);
    return duo_halved(k, lanes) && k > K_W'(k_max / 2);
  endfunction

  // Windows M of a job
  function automatic logic [JOB_WIN_W-1:0] job_windows(logic [K_W-1:0] k, logic [CODE_W-1:0] code,
                                                   int unsigned lanes);
    logic [JOB_WIN_W-1:0] windows;
    if (k >= K_W'(32 * lanes)) windows = JOB_WIN_W'(lanes);
    else windows = JOB_WIN_W'(k >> 5);
    if (code == CODE_DUO && duo_halved(k, lanes)) windows = windows >> 1;
    return windows;
  endfunction

  // Radix-4 steps or couples W of one window of a job
  function automatic logic [K_W-1:0] job_win_steps(logic [K_W-1:0] k, logic [CODE_W-1:0] code,
                                                   int unsigned lanes);
    if (k < K_W'(32 * lanes)) return K_W'(16);
    if (code == CODE_DUO && duo_halved(k, lanes)) return k >> $clog2(lanes);
    return k >> $clog2(2 * lanes);
  endfunction

  function automatic alf_rate_t rate_of(alf_pset_t ps, logic [RATE_W-1:0] sel);
    return alf_rate_t'(ps.rates[sel]);
  endfunction

  // Bound on an engine's decode time for one block, in cycles
  function automatic logic [TIME_W+3:0] decode_bound(logic [K_W-1:0] k, logic [ITER_W-1:0] iters,
                                                      int unsigned lanes,
                                                      logic [CODE_W-1:0] code = CODE_BINARY);
    logic [K_W-1:0] half_steps;
    logic [TIME_W+3:0] half_time;
    half_steps = job_win_steps(k, code, lanes);
    half_time = (TIME_W + 4)'(half_steps) + (TIME_W + 4)'(HALF_LAT);
    return (TIME_W + 4)'(iters) * half_time * 2 + (TIME_W + 4)'(BLOCK_OVH);
  endfunction

  // Check word of an input request: EPOCH in the high byte, and the reversed ID folded with the
  // high half of the request number in the low byte. Under one EPOCH an ID therefore comes back
  // with the same word only after 65,536 requests.
  function automatic logic [REQ_CHECK_W-1:0] check_word(logic [EPOCH_W-1:0] epoch,
                                                        logic [REQ_NUM_W-1:0] number);
    logic [REQ_ID_W-1:0] reversed;
    for (int b = 0; b < REQ_ID_W; b++) reversed[b] = number[REQ_ID_W-1-b];
    return {epoch, reversed ^ CHECK_SALT ^ number[REQ_NUM_W-1:REQ_ID_W]};
  endfunction

endpackage
