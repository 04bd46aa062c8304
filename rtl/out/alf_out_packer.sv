// Output packer

module alf_out_packer
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    parameter type mem_req_t = alf_mem_req_t,
    parameter type mem_wr_dat_t = alf_mem_wr_dat_t,
    parameter type mem_wr_rsp_t = alf_mem_wr_rsp_t
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         res_valid,
    output logic         res_ready,
    input  alf_dec_res_t res,
    input  logic         hd_valid,
    output logic         hd_ready,
    input  alf_hd_beat_t hd,
    output logic         wr_req_valid,
    input  logic         wr_req_ready,
    output mem_req_t     wr_req,
    output logic         wr_dat_valid,
    input  logic         wr_dat_ready,
    output mem_wr_dat_t  wr_dat,
    input  logic         wr_rsp_valid,
    output logic         wr_rsp_ready,
    input  mem_wr_rsp_t  wr_rsp,
    output logic         rep_valid,
    input  logic         rep_ready,
    output alf_report_t  rep
);

endmodule
