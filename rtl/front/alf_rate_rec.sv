// Rate recovery

module alf_rate_rec
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 job_valid,
    output logic                                 job_ready,
    input  alf_job_t                             job,
    input  logic        [                   7:0] epoch,
    input  logic        [                  23:0] input_timeout,
    output logic                                 req_valid,
    input  logic                                 req_ready,
    output alf_in_req_t                          req,
    input  logic        [LLR_PER_BEAT*LLR_IN_W-1:0] s_tdata,
    input  logic        [      LLR_PER_BEAT-1:0] s_tkeep,
    input  logic                                 s_tlast,
    input  logic        [        2*REQ_ID_W-1:0] s_tuser,
    input  logic                                 s_tvalid,
    output logic                                 s_tready,
    output logic                                 grp_valid,
    input  logic                                 grp_ready,
    output alf_grp_t                             grp,
    output logic                                 rep_valid,
    input  logic                                 rep_ready,
    output alf_report_t                          rep,
    output logic                                 drop_event
);

endmodule
