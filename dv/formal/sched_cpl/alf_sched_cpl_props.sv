// Completion unit properties

// The proof checks each property on the present state, which takes one step less of induction
// than the concurrent form that simulation runs
`ifdef FORMAL
`define ALF_CPL_CHECK(label, expr) always_comb if (rst_n) label : assert (expr);
`else
`define ALF_CPL_CHECK(label, expr) \
  label : assert property (@(posedge clk) disable iff (!rst_n) (expr));
`endif

module alf_sched_cpl_props
  import alf_pkg::*;
  import alf_sched_pkg::*;
#(
    // The record queue depth must be a power of two for the pointer sums below
    parameter int RECORDS = 8,
    parameter bit CHECK_RING = 1'b1,
    localparam int INFLIGHT_W = ROB_W + 1,
    localparam int RECORD_PTR_W = $clog2(RECORDS),
    localparam int RECORD_CNT_W = $clog2(RECORDS + 1)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic           [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_cons,
    input logic           [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_prod,
    input logic           [NUM_QUEUES-1:0]                 room,
    input logic           [NUM_QUEUES-1:0][     ROB_W-1:0] rob_tail,
    input logic                                            alloc_valid,
    input logic           [   QUEUE_W-1:0]                 alloc_queue,
    input logic                                            wr_req_valid,
    input logic                                            wr_dat_valid,
    input logic                                            cpl_event_valid,
    // Only the queue of an event and of a record matters here
    // verilator lint_off UNUSEDSIGNAL
    input alf_cpl_event_t                                  cpl_event,

    input logic              [ NUM_ENTRIES-1:0]                 entry_in_use,
    input logic              [ NUM_ENTRIES-1:0]                 entry_done,
    input logic              [ NUM_ENTRIES-1:0]                 entry_sent,
    input logic              [  NUM_QUEUES-1:0][     ROB_W-1:0] issue_ptr,
    input logic              [  NUM_QUEUES-1:0][     ROB_W-1:0] release_ptr,
    input logic              [  NUM_QUEUES-1:0][INFLIGHT_W-1:0] inflight,
    input logic              [  NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_write_idx,
    input logic              [  NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_mask,
    input logic                                                 pick,
    input logic              [     QUEUE_W-1:0]                 pick_queue,
    input logic              [  ENTRY_ID_W-1:0]                 pick_entry,
    input logic                                                 write_valid,
    input logic              [     QUEUE_W-1:0]                 write_queue,
    input logic              [       ROB_W-1:0]                 write_rob,
    input logic                                                 response,
    input alf_sched_record_t                                    record_head,
    input alf_sched_record_t                                    record_slots [RECORDS],
    // verilator lint_on UNUSEDSIGNAL
    input logic              [RECORD_PTR_W-1:0]                 record_rd_ptr,
    input logic              [RECORD_PTR_W-1:0]                 record_wr_ptr,
    input logic              [RECORD_CNT_W-1:0]                 record_count
);

  logic [NUM_QUEUES-1:0][INFLIGHT_W-1:0] pending;
  logic [NUM_QUEUES-1:0][ROB_W-1:0] alloc_seq;
  logic [NUM_QUEUES-1:0][ROB_W-1:0] issue_seq;
  logic [NUM_QUEUES-1:0][ROB_W-1:0] release_seq;
  logic alloc_last;
  logic [NUM_QUEUES-1:0] alloc_last_queue;

  // Count jobs per queue from reservation to completion event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      alloc_seq <= '0;
      issue_seq <= '0;
      release_seq <= '0;
      alloc_last <= 1'b0;
      alloc_last_queue <= '0;
    end else begin
      alloc_last <= alloc_valid;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        alloc_last_queue[q] <= alloc_valid && (alloc_queue == QUEUE_W'(q));
        pending[q] <= pending[q] + INFLIGHT_W'(alloc_valid && (alloc_queue == QUEUE_W'(q))) -
            INFLIGHT_W'(cpl_event_valid && (cpl_event.qid == QUEUE_W'(q)));
      end
      if (alloc_valid) alloc_seq[alloc_queue] <= alloc_seq[alloc_queue] + ROB_W'(1);
      if (pick) issue_seq[pick_queue] <= issue_seq[pick_queue] + ROB_W'(1);
      if (response) release_seq[record_head.qid] <= release_seq[record_head.qid] + ROB_W'(1);
    end
  end

  // Records of each queue waiting in the record queue and its input stage
  logic [NUM_QUEUES-1:0][RECORD_CNT_W-1:0] queued;
  logic [NUM_QUEUES-1:0][ROB_W-1:0] sent_count;
  logic [RECORDS-1:0] record_in_order;

  always_comb begin
    queued = '0;
    record_in_order = '1;
    for (int j = 0; j < RECORDS; j++) begin
      // verilator lint_off UNUSEDSIGNAL
      alf_sched_record_t slot;
      // verilator lint_on UNUSEDSIGNAL
      slot = record_slots[record_rd_ptr+RECORD_PTR_W'(j)];
      if (32'(record_count) > j) begin
        record_in_order[j] = (slot.rob_idx == release_ptr[slot.qid] + ROB_W'(queued[slot.qid]));
        queued[slot.qid]   = queued[slot.qid] + RECORD_CNT_W'(1);
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) sent_count[q] = issue_ptr[q] - release_ptr[q];
  end

  // Reorder entry state against the pointers of its queue
  logic [NUM_ENTRIES-1:0] entry_consistent;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic [QUEUE_W-1:0] q;
      logic [  ROB_W-1:0] offset;
      q = QUEUE_W'(e / ROB_DEPTH);
      offset = ROB_W'(e) - release_ptr[q];
      entry_consistent[e] = (entry_in_use[e] == (INFLIGHT_W'(offset) < inflight[q])) &&
          (entry_sent[e] == (offset < sent_count[q])) && (!entry_sent[e] || entry_done[e]) &&
          (!entry_done[e] || entry_in_use[e]);
    end
  end

  // Ring occupancy with every reserved slot counted
  logic [NUM_QUEUES-1:0] ring_consistent;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [RING_IDX_W:0] used;
      used = (RING_IDX_W + 1)'((cq_prod[q] - cq_cons[q]) & cq_mask[q]) +
          (RING_IDX_W + 1)'(inflight[q]);
      ring_consistent[q] = (used <= (RING_IDX_W + 1)'(cq_mask[q])) &&
          (!room[q] || alloc_last_queue[q] || (used < (RING_IDX_W + 1)'(cq_mask[q]))) &&
          ((cq_prod[q] & ~cq_mask[q]) == '0) &&
          (cq_write_idx[q] == ((cq_prod[q] + RING_IDX_W'(sent_count[q])) & cq_mask[q]));
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    // Properties
    `ALF_CPL_CHECK(a_one_completion,
                   !(cpl_event_valid && cpl_event.qid == QUEUE_W'(q)) || (pending[q] != '0))
    `ALF_CPL_CHECK(a_pending_bound, pending[q] <= INFLIGHT_W'(ROB_DEPTH))
    `ALF_CPL_CHECK(a_alloc_in_order,
                   !(alloc_valid && alloc_queue == QUEUE_W'(q)) || (rob_tail[q] == alloc_seq[q] &&
                   !entry_in_use[{QUEUE_W'(q), rob_tail[q]}] &&
                   inflight[q] < INFLIGHT_W'(ROB_DEPTH)))
    `ALF_CPL_CHECK(a_issue_in_order,
                   !(pick && pick_queue == QUEUE_W'(q)) ||
                   (pick_entry == {QUEUE_W'(q), issue_seq[q]} && entry_in_use[pick_entry] &&
                   entry_done[pick_entry]))
    `ALF_CPL_CHECK(a_release_in_order,
                   !(response && record_head.qid == QUEUE_W'(q)) ||
                   (record_head.rob_idx == release_seq[q] &&
                   entry_sent[{QUEUE_W'(q), release_seq[q]}]))

    // Invariants that make the properties inductive
    `ALF_CPL_CHECK(a_pointers,
                   inflight[q] <= INFLIGHT_W'(ROB_DEPTH) && rob_tail[q] == alloc_seq[q] &&
                   issue_ptr[q] == issue_seq[q] && release_ptr[q] == release_seq[q] &&
                   rob_tail[q] - release_ptr[q] == ROB_W'(inflight[q]) &&
                   pending[q] == inflight[q] +
                   INFLIGHT_W'(cpl_event_valid && cpl_event.qid == QUEUE_W'(q)) &&
                   INFLIGHT_W'(sent_count[q]) <= inflight[q] &&
                   (!room[q] || alloc_last_queue[q] || inflight[q] < INFLIGHT_W'(ROB_DEPTH)) &&
                   32'(sent_count[q]) ==
                   32'(queued[q]) + 32'(write_valid && write_queue == QUEUE_W'(q)))

    // Completion ring slots, proved apart from the ordering
    if (CHECK_RING) begin : g_ring
      `ALF_CPL_CHECK(a_slot_free,
                     !(pick && pick_queue == QUEUE_W'(q)) ||
                     (((cq_write_idx[q] - cq_cons[q]) & cq_mask[q]) < cq_mask[q]))
      `ALF_CPL_CHECK(a_ring, ring_consistent[q])
    end
  end

  `ALF_CPL_CHECK(a_entries, &entry_consistent)
  `ALF_CPL_CHECK(
      a_records,
      &record_in_order && 32'(record_count) + 32'(write_valid) <= RECORDS && record_wr_ptr == record_rd_ptr + RECORD_PTR_W'(record_count))
  `ALF_CPL_CHECK(
      a_write_stage,
      !write_valid || (write_rob == release_ptr[write_queue] + ROB_W'(queued[write_queue]) && !wr_req_valid && !wr_dat_valid))
  `ALF_CPL_CHECK(
      a_alloc_spacing,
      !(alloc_valid && alloc_last) && alloc_last == (alloc_last_queue != '0) && (alloc_last_queue & (alloc_last_queue - 1'b1)) == '0)

endmodule
