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

    input  alf_sched_harq_t                  head_harq  [NUM_QUEUES],
    output logic            [NUM_QUEUES-1:0] head_hazard,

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
  logic [HAZARD_SLOT_W-1:0] free_slot;
  logic [NUM_QUEUES-1:0][HAZARD_DEPTH-1:0] src_match;
  logic [NUM_QUEUES-1:0][HAZARD_DEPTH-1:0] dst_match;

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

  // Flags are one cycle old when dispatch reads them, which is safe because dispatch never
  // takes a job in the cycle after it added an entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_hazard <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        head_hazard[q] <= (head_harq[q].combine && (src_match[q] != '0)) ||
            (head_harq[q].store && ((dst_match[q] != '0) || full));
      end
    end
  end

  // Add at dispatch, remove on the job's report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries <= '0;
    end else begin
      for (int i = 0; i < HAZARD_DEPTH; i++) begin
        if (release_valid && in_use[i] && (entries[i].entry == release_entry)) begin
          entries[i].valid <= 1'b0;
        end
      end
      if (insert) begin
        entries[free_slot] <= '{valid: 1'b1, entry: take_entry, dst: head_harq[take_queue].dst};
      end
    end
  end

`ifndef SYNTHESIS
  logic take_clear;
  assign take_clear = !(head_harq[take_queue].combine && (src_match[take_queue] != '0)) &&
      !(head_harq[take_queue].store && ((dst_match[take_queue] != '0) || full));

  a_take_clear :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> take_clear)
  else $error("alf_sched_hazard: queue %0d dispatched onto a HARQ buffer in flight", take_queue);
  a_insert_room :
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> !full);
  a_release_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $onehot0(in_use & {HAZARD_DEPTH{release_valid}} &
                            entry_matches(entries, release_entry)));
  a_insert_new_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   insert |-> entry_matches(entries, take_entry) == '0);

  function automatic logic [HAZARD_DEPTH-1:0] entry_matches(hazard_entry_t [HAZARD_DEPTH-1:0] t,
                                                            logic [ENTRY_ID_W-1:0] id);
    logic [HAZARD_DEPTH-1:0] hits;
    for (int i = 0; i < HAZARD_DEPTH; i++) hits[i] = t[i].valid && (t[i].entry == id);
    return hits;
  endfunction
`endif

endmodule
