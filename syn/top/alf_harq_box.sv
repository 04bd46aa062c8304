// HARQ combiner stand-in for top timing

module alf_harq
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    parameter type job_t = alf_job_t,
    parameter type grp_t = alf_grp_t,
    parameter type rep_t = alf_report_t,
    parameter type mem_req_t = alf_mem_req_t,
    parameter type mem_rd_rsp_t = alf_mem_rd_rsp_t,
    parameter type mem_wr_dat_t = alf_mem_wr_dat_t,
    parameter type mem_wr_rsp_t = alf_mem_wr_rsp_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_job_valid,
    output logic        in_job_ready,
    input  job_t        in_job,
    output logic        out_job_valid,
    input  logic        out_job_ready,
    output job_t        out_job,
    input  logic        in_grp_valid,
    output logic        in_grp_ready,
    input  grp_t        in_grp,
    output logic        out_grp_valid,
    input  logic        out_grp_ready,
    output grp_t        out_grp,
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
    output logic        rep_valid,
    input  logic        rep_ready,
    output rep_t        rep
);

  localparam int IN_W = $bits(
      {
        in_job_valid,
        in_job,
        out_job_ready,
        in_grp_valid,
        in_grp,
        out_grp_ready,
        rd_req_ready,
        rd_rsp_valid,
        rd_rsp,
        wr_req_ready,
        wr_dat_ready,
        wr_rsp_valid,
        wr_rsp,
        rep_ready
      }
  );
  localparam int OUT_W = $bits(
      {
        in_job_ready,
        out_job_valid,
        out_job,
        in_grp_ready,
        out_grp_valid,
        out_grp,
        rd_req_valid,
        rd_req,
        rd_rsp_ready,
        wr_req_valid,
        wr_req,
        wr_dat_valid,
        wr_dat,
        wr_rsp_ready,
        rep_valid,
        rep
      }
  );

  logic [ IN_W-1:0] in_q;
  logic [OUT_W-1:0] folded;

  // Register every input
  always_ff @(posedge clk) begin
    in_q <= {
      in_job_valid,
      in_job,
      out_job_ready,
      in_grp_valid,
      in_grp,
      out_grp_ready,
      rd_req_ready,
      rd_rsp_valid,
      rd_rsp,
      wr_req_ready,
      wr_dat_ready,
      wr_rsp_valid,
      wr_rsp,
      rep_ready
    };
  end

  // Fold the registered inputs onto the output width
  always_comb begin
    folded = '0;
    for (int i = 0; i < IN_W; i++) folded[i%OUT_W] ^= in_q[i];
  end

  // Drive every output from a register
  always_ff @(posedge clk) begin
    {in_job_ready, out_job_valid, out_job, in_grp_ready, out_grp_valid, out_grp, rd_req_valid, rd_req,
     rd_rsp_ready, wr_req_valid, wr_req, wr_dat_valid, wr_dat, wr_rsp_ready, rep_valid, rep} <= folded;
  end

endmodule
