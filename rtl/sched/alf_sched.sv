// Job scheduler and descriptor checker

module alf_sched
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    parameter int NUM_REP = 5,
    parameter type mem_req_t = alf_mem_req_t,
    parameter type mem_rd_rsp_t = alf_mem_rd_rsp_t,
    parameter type mem_wr_dat_t = alf_mem_wr_dat_t,
    parameter type mem_wr_rsp_t = alf_mem_wr_rsp_t,
    localparam int NUM_ENGINES = int'(CFG.num_engines)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  alf_queue_cfg_t       qcfg           [NUM_QUEUES],
    output alf_queue_sts_t       qsts           [NUM_QUEUES],
    input  alf_pset_t            psets          [ NUM_PSETS],
    input  logic          [15:0] lead_time,
    output logic                 cpl_event_valid,
    output alf_cpl_event_t       cpl_event,

    output logic        rd_req_valid,
    input  logic        rd_req_ready,
    output mem_req_t    rd_req,
    input  logic        rd_rsp_valid,
    output logic        rd_rsp_ready,
    input  mem_rd_rsp_t rd_rsp,
    output logic        wr_req_valid,
    input  logic        wr_req_ready,
    output mem_req_t    wr_req,
    output logic        wr_dat_valid,
    input  logic        wr_dat_ready,
    output mem_wr_dat_t wr_dat,
    input  logic        wr_rsp_valid,
    output logic        wr_rsp_ready,
    input  mem_wr_rsp_t wr_rsp,

    output logic                                    job_valid,
    input  logic                                    job_ready,
    output alf_job_t                                job,
    input  logic        [    NUM_REP-1:0]           rep_valid,
    output logic        [    NUM_REP-1:0]           rep_ready,
    input  alf_report_t                             rep          [NUM_REP],
    input  logic        [NUM_ENGINES-1:0]           eng_start,
    input  logic        [NUM_ENGINES-1:0]           eng_done,
    input  logic        [NUM_ENGINES-1:0][TIME_W+3:0] eng_remaining
);

endmodule
