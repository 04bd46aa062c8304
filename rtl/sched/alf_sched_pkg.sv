// Scheduler local types

package alf_sched_pkg;
  import alf_pkg::*;

  // Each scheduler unit uses only some of these sizes
  // verilator lint_off UNUSEDPARAM
  localparam int SLOT_W = $clog2(PREFETCH_DEPTH);
  localparam int SLOT_ID_W = QUEUE_W + SLOT_W;
  localparam int NUM_SLOTS = NUM_QUEUES * PREFETCH_DEPTH;
  localparam int ENTRY_ID_W = QUEUE_W + ROB_W;
  localparam int NUM_ENTRIES = NUM_QUEUES * ROB_DEPTH;
  localparam int BOUND_W = TIME_W + 4;
  localparam int STATUS_W = 8;
  localparam int DESC_K_W = 16;
  localparam int HARQ_ADDR_LSB = 6;
  localparam int HAZARD_DEPTH = 16;
  // verilator lint_on UNUSEDPARAM

  // Descriptor fields carried to dispatch
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [PSET_W-1:0]     pset;
    logic [DESC_K_W-1:0]   k;
    logic [7:0]            llr_scale;
    logic                  et_en;
    logic [ITER_W-1:0]     max_iter;
    logic                  harq_combine;
    logic                  harq_store;
    logic                  harq_fmt;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic [AXI_ADDR_W-1:0] harq_src_addr;
    logic [AXI_ADDR_W-1:0] harq_dst_addr;
  } alf_sched_desc_t;

  // HARQ and operation fields of a waiting descriptor, seen by dispatch
  typedef struct packed {
    logic                                encode;
    logic                                combine;
    logic                                store;
    logic [AXI_ADDR_W-1:HARQ_ADDR_LSB]   src;
    logic [AXI_ADDR_W-1:HARQ_ADDR_LSB]   dst;
  } alf_sched_harq_t;

  // Fetched descriptor summary for the checker
  typedef struct packed {
    logic [PSET_W-1:0]   pset;
    logic [RATE_W-1:0]   rate;
    logic [DESC_K_W-1:0] k;
    logic [ITER_W-1:0]   max_iter;
    logic [STATUS_W-1:0] status;
  } alf_sched_slot_t;

  // Parameter set and rate entry as checked, with the windows of the job's code
  typedef struct packed {
    alf_rate_t            rate;
    logic [CODE_W-1:0]    code;
    logic [JOB_WIN_W-1:0] windows;
    logic [K_W-1:0]       win_steps;
    logic [P_W-1:0]       p;
    logic [3:0][P_W-1:0]  s;
    logic [3:0]           ext_scale;
    logic [CRC_MAX-1:0]   crc_poly;
    logic [4:0]           crc_len;
  } alf_sched_snap_t;

  // Reorder entry fields known at dispatch
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [DESC_K_W-1:0]   k;
    logic [RING_IDX_W-1:0] desc_index;
    logic                  encode;
  } alf_sched_entry_t;

  // Reorder entry fields from the report
  typedef struct packed {
    logic [STATUS_W-1:0] status;
    logic [ITER_W-1:0]   iterations;
    logic [COUNT_W-1:0]  clip_count;
    logic [COUNT_W-1:0]  nonzero_count;
  } alf_sched_result_t;

  // Completion record write awaiting its response
  typedef struct packed {
    logic [QUEUE_W-1:0]  qid;
    logic [ROB_W-1:0]    rob_idx;
    logic                encode;
    logic [STATUS_W-1:0] status;
    logic [COUNT_W-1:0]  clip_count;
  } alf_sched_record_t;

  // Index mask of a ring, with the size clamped to the legal range
  function automatic logic [RING_IDX_W-1:0] ring_mask(logic [3:0] log2_size);
    logic [3:0] bits;
    bits = log2_size;
    if (bits < 4'(RING_LOG2_MIN)) bits = 4'(RING_LOG2_MIN);
    if (bits > 4'(RING_LOG2_MAX)) bits = 4'(RING_LOG2_MAX);
    return RING_IDX_W'((32'd1 << bits) - 32'd1);
  endfunction

  // Statuses that carry iterations and counts
  function automatic logic decoded_status(logic [STATUS_W-1:0] status);
    return (status == ST_OK) || (status == ST_CRC_FAIL) || (status == ST_NO_CRC);
  endfunction

endpackage
