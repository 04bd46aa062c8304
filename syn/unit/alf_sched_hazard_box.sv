// HARQ hazard table stand-in for scheduler timing

module alf_sched_hazard
  import alf_pkg::*;
  import alf_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue heads
    input  logic            [NUM_QUEUES-1:0] head_valid,
    input  alf_sched_harq_t                  head_harq  [NUM_QUEUES],
    output logic            [NUM_QUEUES-1:0] head_hazard,
    input  logic                             pop_valid,
    input  logic            [   QUEUE_W-1:0] pop_queue,

    // Table updates
    input logic                              take_valid,
    input logic [               QUEUE_W-1:0] take_queue,
    input logic                              add_valid,
    input logic [            ENTRY_ID_W-1:0] add_entry,
    input logic [AXI_ADDR_W-1:HARQ_ADDR_LSB] add_dst,
    input logic                              release_valid,
    input logic [            ENTRY_ID_W-1:0] release_entry
);

  alf_sched_harq_t [NUM_QUEUES-1:0] head_harq_packed;

  localparam int IN_W = $bits(
      {
        head_valid,
        head_harq_packed,
        pop_valid,
        pop_queue,
        take_valid,
        take_queue,
        add_valid,
        add_entry,
        add_dst,
        release_valid,
        release_entry
      }
  );
  localparam int OUT_W = $bits(head_hazard);

  // Pack the unpacked inputs
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) head_harq_packed[q] = head_harq[q];
  end

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk(clk),
      .in_bits({
        head_valid,
        head_harq_packed,
        pop_valid,
        pop_queue,
        take_valid,
        take_queue,
        add_valid,
        add_entry,
        add_dst,
        release_valid,
        release_entry
      }),
      .out_bits(head_hazard)
  );

endmodule
