// Completion stage stand-in for scheduler timing

module alf_sched_cpl
  import alf_pkg::*;
  import alf_sched_pkg::*;
#(
    parameter type mem_req_t = alf_mem_req_t,
    parameter type mem_wr_dat_t = alf_mem_wr_dat_t,
    parameter type mem_wr_rsp_t = alf_mem_wr_rsp_t
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [NUM_QUEUES-1:0][AXI_ADDR_W-1:0] cq_base,
    input  logic [NUM_QUEUES-1:0][           3:0] cq_log2,
    input  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_cons,
    output logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_prod,
    output logic [NUM_QUEUES-1:0]                 busy,

    // Reorder entries and results
    output logic              [NUM_QUEUES-1:0]            room,
    output logic              [NUM_QUEUES-1:0][ROB_W-1:0] rob_tail,
    input  logic                                          alloc_valid,
    input  logic              [   QUEUE_W-1:0]            alloc_queue,
    input  logic                                          alloc_external,
    input  logic                                          entry_valid,
    input  logic              [ENTRY_ID_W-1:0]            entry_id,
    input  alf_sched_entry_t                              entry,
    input  logic                                          result_valid,
    input  logic                                          result_external,
    input  logic              [ENTRY_ID_W-1:0]            result_entry,
    input  alf_sched_result_t                             result,

    // Completion writes
    output logic        wr_req_valid,
    input  logic        wr_req_ready,
    output mem_req_t    wr_req,
    output logic        wr_dat_valid,
    input  logic        wr_dat_ready,
    output mem_wr_dat_t wr_dat,
    input  logic        wr_rsp_valid,
    output logic        wr_rsp_ready,
    input  mem_wr_rsp_t wr_rsp,

    output logic           cpl_event_valid,
    output alf_cpl_event_t cpl_event
);

  localparam int IN_W = $bits(
      {
        cq_base,
        cq_log2,
        cq_cons,
        alloc_valid,
        alloc_queue,
        alloc_external,
        entry_valid,
        entry_id,
        entry,
        result_valid,
        result_external,
        result_entry,
        result,
        wr_req_ready,
        wr_dat_ready,
        wr_rsp_valid,
        wr_rsp
      }
  );
  localparam int OUT_W = $bits(
      {
        cq_prod,
        busy,
        room,
        rob_tail,
        wr_req_valid,
        wr_req,
        wr_dat_valid,
        wr_dat,
        wr_rsp_ready,
        cpl_event_valid,
        cpl_event
      }
  );

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk(clk),
      .in_bits({
        cq_base,
        cq_log2,
        cq_cons,
        alloc_valid,
        alloc_queue,
        alloc_external,
        entry_valid,
        entry_id,
        entry,
        result_valid,
        result_external,
        result_entry,
        result,
        wr_req_ready,
        wr_dat_ready,
        wr_rsp_valid,
        wr_rsp
      }),
      .out_bits(out_q)
  );

  assign {
    cq_prod,
    busy,
    room,
    rob_tail,
    wr_req_valid,
    wr_req,
    wr_dat_valid,
    wr_dat,
    wr_rsp_ready,
    cpl_event_valid,
    cpl_event
  } = out_q;

endmodule
