// Descriptor fetch stand-in for scheduler timing

module alf_sched_fetch
  import alf_pkg::*;
  import alf_sched_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    parameter type mem_req_t = alf_mem_req_t,
    parameter type mem_rd_rsp_t = alf_mem_rd_rsp_t
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [NUM_QUEUES-1:0]                 enable,
    input  logic [NUM_QUEUES-1:0][AXI_ADDR_W-1:0] dq_base,
    input  logic [NUM_QUEUES-1:0][           3:0] dq_log2,
    input  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] dq_prod,
    output logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] dq_cons,
    output logic [NUM_QUEUES-1:0]                 busy,

    // Descriptor reads
    output logic        rd_req_valid,
    input  logic        rd_req_ready,
    output mem_req_t    rd_req,
    input  logic        rd_rsp_valid,
    output logic        rd_rsp_ready,
    input  mem_rd_rsp_t rd_rsp,

    // Checker side
    output logic            [NUM_QUEUES-1:0]             cand_valid,
    output alf_sched_slot_t                              cand       [NUM_QUEUES],
    output logic            [NUM_QUEUES-1:0][SLOT_W-1:0] cand_slot,
    input  logic                                         take_valid,
    input  logic            [   QUEUE_W-1:0]             take_queue,
    input  logic                                         done_valid,
    input  logic            [ SLOT_ID_W-1:0]             done_slot,
    input  logic            [  STATUS_W-1:0]             done_status,
    input  logic            [   BOUND_W-1:0]             done_bound,

    // Dispatch side
    output logic            [            NUM_QUEUES-1:0]                 head_valid,
    output logic            [            NUM_QUEUES-1:0]                 head_good,
    output logic            [            NUM_QUEUES-1:0][    SLOT_W-1:0] head_slot,
    output logic            [            NUM_QUEUES-1:0][  STATUS_W-1:0] head_status,
    output logic            [            NUM_QUEUES-1:0][   BOUND_W-1:0] head_bound,
    output logic            [            NUM_QUEUES-1:0][RING_IDX_W-1:0] head_index,
    output alf_sched_harq_t                                              head_harq  [NUM_QUEUES],
    input  logic                                                         pop_valid,
    input  logic            [               QUEUE_W-1:0]                 pop_queue,
    input  logic                                                         desc_re,
    input  logic            [             SLOT_ID_W-1:0]                 desc_raddr,
    output alf_sched_desc_t                                              pop_desc,
    output logic                                                         pop_store,
    output logic            [AXI_ADDR_W-1:HARQ_ADDR_LSB]                 pop_dst
);

  alf_sched_slot_t [NUM_QUEUES-1:0] cand_packed;
  alf_sched_harq_t [NUM_QUEUES-1:0] head_harq_packed;

  localparam int IN_W = $bits(
      {
        enable,
        dq_base,
        dq_log2,
        dq_prod,
        rd_req_ready,
        rd_rsp_valid,
        rd_rsp,
        take_valid,
        take_queue,
        done_valid,
        done_slot,
        done_status,
        done_bound,
        pop_valid,
        pop_queue,
        desc_re,
        desc_raddr
      }
  );
  localparam int OUT_W = $bits(
      {
        dq_cons,
        busy,
        rd_req_valid,
        rd_req,
        rd_rsp_ready,
        cand_valid,
        cand_packed,
        cand_slot,
        head_valid,
        head_good,
        head_slot,
        head_status,
        head_bound,
        head_index,
        head_harq_packed,
        pop_desc,
        pop_store,
        pop_dst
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
        enable,
        dq_base,
        dq_log2,
        dq_prod,
        rd_req_ready,
        rd_rsp_valid,
        rd_rsp,
        take_valid,
        take_queue,
        done_valid,
        done_slot,
        done_status,
        done_bound,
        pop_valid,
        pop_queue,
        desc_re,
        desc_raddr
      }),
      .out_bits(out_q)
  );

  assign {
    dq_cons,
    busy,
    rd_req_valid,
    rd_req,
    rd_rsp_ready,
    cand_valid,
    cand_packed,
    cand_slot,
    head_valid,
    head_good,
    head_slot,
    head_status,
    head_bound,
    head_index,
    head_harq_packed,
    pop_desc,
    pop_store,
    pop_dst
  } = out_q;

  // Unpack the per-queue outputs
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cand[q] = cand_packed[q];
      head_harq[q] = head_harq_packed[q];
    end
  end

endmodule
