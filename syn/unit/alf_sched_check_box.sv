// Descriptor checker stand-in for scheduler timing

module alf_sched_check
  import alf_pkg::*;
  import alf_sched_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP
) (
    input logic      clk,
    input logic      rst_n,
    input alf_pset_t psets[NUM_PSETS],

    // Prefetch slots
    input  logic            [NUM_QUEUES-1:0]             cand_valid,
    input  alf_sched_slot_t                              cand       [NUM_QUEUES],
    input  logic            [NUM_QUEUES-1:0][SLOT_W-1:0] cand_slot,
    output logic                                         take_valid,
    output logic            [   QUEUE_W-1:0]             take_queue,
    output logic                                         done_valid,
    output logic            [ SLOT_ID_W-1:0]             done_slot,
    output logic            [  STATUS_W-1:0]             done_status,
    output logic            [   BOUND_W-1:0]             done_bound,

    // Snapshot read by dispatch
    input  logic                            snap_re,
    input  logic            [SLOT_ID_W-1:0] snap_raddr,
    output alf_sched_snap_t                 snap_rdata
);

  alf_pset_t [NUM_PSETS-1:0] psets_packed;
  alf_sched_slot_t [NUM_QUEUES-1:0] cand_packed;

  localparam int IN_W = $bits(
      {psets_packed, cand_valid, cand_packed, cand_slot, snap_re, snap_raddr}
  );
  localparam int OUT_W = $bits(
      {take_valid, take_queue, done_valid, done_slot, done_status, done_bound, snap_rdata}
  );

  logic [OUT_W-1:0] out_q;

  // Pack the unpacked inputs
  always_comb begin
    for (int p = 0; p < NUM_PSETS; p++) psets_packed[p] = psets[p];
    for (int q = 0; q < NUM_QUEUES; q++) cand_packed[q] = cand[q];
  end

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk     (clk),
      .in_bits ({psets_packed, cand_valid, cand_packed, cand_slot, snap_re, snap_raddr}),
      .out_bits(out_q)
  );

  assign {take_valid, take_queue, done_valid, done_slot, done_status, done_bound, snap_rdata} = out_q;

endmodule
