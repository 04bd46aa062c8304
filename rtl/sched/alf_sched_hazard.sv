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

    input logic                  take_valid,
    input logic [   QUEUE_W-1:0] take_queue,
    input logic [ENTRY_ID_W-1:0] take_entry,
    input logic                  release_valid,
    input logic [ENTRY_ID_W-1:0] release_entry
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
  logic insert;
  logic add_valid;
  logic [ENTRY_ID_W-1:0] add_entry;
  logic [AXI_ADDR_W-1:HARQ_ADDR_LSB] add_dst;
  logic [HAZARD_SLOT_W-1:0] free_slot;
  logic [NUM_QUEUES-1:0][HAZARD_DEPTH-1:0] src_match;
  logic [NUM_QUEUES-1:0][HAZARD_DEPTH-1:0] dst_match;
  logic [NUM_QUEUES-1:0] head_harq_job;
  logic [NUM_QUEUES-1:0] flag;
  logic [NUM_QUEUES-1:0] flag_current;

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
    insert = take_valid && head_harq[take_queue].store;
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

  // Register the flags for timing. A flag is current only when it was computed for the head
  // that is now at the front of its queue and no entry was taken or added since, so a HARQ head
  // waits one cycle after it arrives and two after every STORE dispatch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag <= '0;
      flag_current <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        flag[q] <= (head_harq[q].combine && (src_match[q] != '0)) ||
            (head_harq[q].store && ((dst_match[q] != '0) || full));
        flag_current[q] <= head_valid[q] && !(pop_valid && (pop_queue == QUEUE_W'(q))) &&
            !insert && !add_valid;
      end
    end
  end

  // Hold back a HARQ head until its flag is current and clear
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_harq_job[q] = head_harq[q].combine || head_harq[q].store;
      head_hazard[q] = head_harq_job[q] && (!flag_current[q] || flag[q]);
    end
  end

  // Register the dispatched STORE job. It is added in the next cycle, so that the dispatch
  // choice reaches only these registers and not the write enables of every entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid <= 1'b0;
      add_entry <= '0;
      add_dst   <= '0;
    end else begin
      add_valid <= insert;
      if (insert) begin
        add_entry <= take_entry;
        add_dst   <= head_harq[take_queue].dst;
      end
    end
  end

  // Add after dispatch, remove on the job's report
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
  // Compare the dispatched head with the table as it stands, apart from the registered flags
  logic take_clear;
  assign take_clear = !(head_harq[take_queue].combine &&
                        (entry_buffers(entries, head_harq[take_queue].src) != '0)) &&
      !(head_harq[take_queue].store &&
        ((entry_buffers(entries, head_harq[take_queue].dst) != '0) || (&in_use)));

  a_take_clear :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> take_clear)
  else $error("alf_sched_hazard: queue %0d dispatched onto a HARQ buffer in flight", take_queue);
  alf_sched_harq_t [NUM_QUEUES-1:0] head_harq_seen;
  always_comb for (int q = 0; q < NUM_QUEUES; q++) head_harq_seen[q] = head_harq[q];

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_head_checks
    a_checked_head_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     head_valid[q] && !(pop_valid && (pop_queue == QUEUE_W'(q))) |=>
                     $stable(head_harq_seen[q]));
  end
  a_insert_room :
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> !full);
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
