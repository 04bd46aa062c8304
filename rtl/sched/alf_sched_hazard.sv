// HARQ buffers of STORE jobs in flight

module alf_sched_hazard
  import alf_pkg::*;
  import alf_sched_pkg::*;
(
    input logic clk,
    // Assertions use rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic            [NUM_QUEUES-1:0] head_valid,
    input  alf_sched_harq_t                  head_harq  [NUM_QUEUES],
    output logic            [NUM_QUEUES-1:0] head_hazard,
    input  logic                             pop_valid,
    input  logic            [   QUEUE_W-1:0] pop_queue,

    input logic                              take_valid,
    input logic [               QUEUE_W-1:0] take_queue,
    input logic                              add_valid,
    input logic [            ENTRY_ID_W-1:0] add_entry,
    input logic [AXI_ADDR_W-1:HARQ_ADDR_LSB] add_dst,
    input logic                              release_valid,
    input logic [            ENTRY_ID_W-1:0] release_entry
);

  localparam int HAZARD_SLOT_W = $clog2(HAZARD_DEPTH);

  typedef struct packed {
    logic                              valid;
    logic [ENTRY_ID_W-1:0]             entry;
    logic [AXI_ADDR_W-1:HARQ_ADDR_LSB] dst;
  } hazard_entry_t;

  hazard_entry_t [HAZARD_DEPTH-1:0] entries;
  logic [HAZARD_DEPTH-1:0] in_use;
  logic full;
  logic [HAZARD_SLOT_W-1:0] free_slot;
  logic [NUM_QUEUES-1:0][HAZARD_DEPTH-1:0] src_match;
  logic [NUM_QUEUES-1:0][HAZARD_DEPTH-1:0] dst_match;
  logic [NUM_QUEUES-1:0] head_harq_job;
  logic [NUM_QUEUES-1:0] flag;

  always_comb begin
    for (int i = 0; i < HAZARD_DEPTH; i++) in_use[i] = entries[i].valid;
    full = &in_use;
  end

  // Lowest free entry
  always_comb begin
    free_slot = '0;
    for (int i = HAZARD_DEPTH - 1; i >= 0; i--) begin
      if (!in_use[i]) free_slot = HAZARD_SLOT_W'(i);
    end
  end

  // Compare every queue head with every entry
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int i = 0; i < HAZARD_DEPTH; i++) begin
        src_match[q][i] = in_use[i] && (entries[i].dst == head_harq[q].src);
        dst_match[q][i] = in_use[i] && (entries[i].dst == head_harq[q].dst);
      end
    end
  end

  // Flag each head against the table
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_harq_job[q] = head_harq[q].combine || head_harq[q].store;
      flag[q] = (head_harq[q].combine && (src_match[q] != '0)) ||
          (head_harq[q].store && ((dst_match[q] != '0) || full));
    end
  end

  // Register the hold for timing. A HARQ head is released only by a clear flag computed in the
  // previous cycle, while it was checked and no entry was added. The dispatch cycle itself does
  // not hold it, because no dispatch follows a dispatch, and the head that a pop uncovers is
  // flagged in that gap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_hazard <= '1;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        head_hazard[q] <= head_harq_job[q] && (!head_valid[q] || add_valid || flag[q]);
      end
    end
  end

  // Add in the cycle after dispatch, remove on the job's report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries <= '0;
    end else begin
      for (int i = 0; i < HAZARD_DEPTH; i++) begin
        if (release_valid && in_use[i] && (entries[i].entry == release_entry)) begin
          entries[i].valid <= 1'b0;
        end
      end
      if (add_valid) begin
        entries[free_slot] <= '{valid: 1'b1, entry: add_entry, dst: add_dst};
      end
    end
  end

`ifndef SYNTHESIS
  // Compare the dispatched head with the table and the entry being added, apart from the
  // registered flags
  logic take_clear;
  logic [HAZARD_DEPTH-1:0] pending;
  assign pending = add_valid ? (HAZARD_DEPTH'(1) << free_slot) : '0;
  assign take_clear = !(head_harq[take_queue].combine &&
                        ((entry_buffers(entries, head_harq[take_queue].src) != '0) ||
                         (add_valid && (add_dst == head_harq[take_queue].src)))) &&
      !(head_harq[take_queue].store &&
        ((entry_buffers(entries, head_harq[take_queue].dst) != '0) ||
         (add_valid && (add_dst == head_harq[take_queue].dst)) || (&(in_use | pending))));

  a_take_clear :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> take_clear)
  else $error("alf_sched_hazard: queue %0d dispatched onto a HARQ buffer in flight", take_queue);
  alf_sched_harq_t [NUM_QUEUES-1:0] head_harq_seen;
  always_comb for (int q = 0; q < NUM_QUEUES; q++) head_harq_seen[q] = head_harq[q];

  // Keep the last dispatched STORE for the add checks
  logic take_store;
  logic [AXI_ADDR_W-1:HARQ_ADDR_LSB] take_dst;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_store <= 1'b0;
      take_dst   <= '0;
    end else begin
      take_store <= take_valid && head_harq[take_queue].store;
      take_dst   <= head_harq[take_queue].dst;
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_head_checks
    a_checked_head_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     head_valid[q] && !(pop_valid && (pop_queue == QUEUE_W'(q))) |=>
                     $stable(head_harq_seen[q]));
  end

  // A held head is the head that was flagged, unless a pop uncovered a new one
  logic [NUM_QUEUES-1:0] popped;
  logic [NUM_QUEUES-1:0] harq_job_flagged;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped <= '0;
      harq_job_flagged <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        popped[q] <= pop_valid && (pop_queue == QUEUE_W'(q));
      end
      harq_job_flagged <= head_harq_job;
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_flagged_checks
    a_flagged_head :
    assert property (@(posedge clk) disable iff (!rst_n)
                     head_valid[q] && !popped[q] |-> head_harq_job[q] == harq_job_flagged[q]);
  end

  a_dispatch_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |=> !pop_valid)
  else $error("alf_sched_hazard: dispatch in the cycle after a dispatch uses a stale hold");
  a_add_follows_store :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid == take_store);
  a_add_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid |-> add_dst == take_dst);
  a_add_room :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid |-> !full);
  a_take_after_add :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid |-> !take_valid);
  a_release_after_add :
  assert property (@(posedge clk) disable iff (!rst_n)
                   add_valid && release_valid |-> release_entry != add_entry);
  a_release_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $onehot0(in_use & {HAZARD_DEPTH{release_valid}} &
                            entry_matches(entries, release_entry)));
  a_insert_new_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   add_valid |-> entry_matches(entries, add_entry) == '0);

  function automatic logic [HAZARD_DEPTH-1:0] entry_matches(hazard_entry_t [HAZARD_DEPTH-1:0] t,
                                                            logic [ENTRY_ID_W-1:0] id);
    logic [HAZARD_DEPTH-1:0] hits;
    for (int i = 0; i < HAZARD_DEPTH; i++) hits[i] = t[i].valid && (t[i].entry == id);
    return hits;
  endfunction

  function automatic logic [HAZARD_DEPTH-1:0] entry_buffers(
      hazard_entry_t [HAZARD_DEPTH-1:0] t, logic [AXI_ADDR_W-1:HARQ_ADDR_LSB] buffer);
    logic [HAZARD_DEPTH-1:0] hits;
    for (int i = 0; i < HAZARD_DEPTH; i++) hits[i] = t[i].valid && (t[i].dst == buffer);
    return hits;
  endfunction
`endif

endmodule
