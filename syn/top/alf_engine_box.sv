// Decoder engine stand-in for top timing

module alf_engine
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    parameter int ENGINE_ID = 0,
    localparam int NUM_LANES = int'(CFG.num_lanes),
    localparam int ROW_W = $clog2(CFG.k_max / (2 * CFG.num_lanes))
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                ld_valid,
    output logic                                ld_ready,
    input  logic                                ld_sop,
    input  logic                                ld_eop,
    input  logic         [           ROW_W-1:0] ld_row,
    input  logic         [NUM_LANES*STEP_W-1:0] ld_data,
    input  alf_job_t                            ld_job,
    output logic                                res_valid,
    input  logic                                res_ready,
    output alf_dec_res_t                        res,
    output logic                                hd_valid,
    input  logic                                hd_ready,
    output alf_hd_beat_t                        hd,
    output logic                                eng_start,
    output logic                                eng_done,
    output logic         [          TIME_W+3:0] eng_remaining
);

  localparam int IN_W = $bits(
      {ld_valid, ld_sop, ld_eop, ld_row, ld_data, ld_job, res_ready, hd_ready}
  );
  localparam int OUT_W = $bits(
      {ld_ready, res_valid, res, hd_valid, hd, eng_start, eng_done, eng_remaining}
  );

  logic [ IN_W-1:0] in_q;
  logic [OUT_W-1:0] folded;

  // Register every input
  always_ff @(posedge clk) begin
    in_q <= {ld_valid, ld_sop, ld_eop, ld_row, ld_data, ld_job, res_ready, hd_ready};
  end

  // Fold the registered inputs onto the output width
  always_comb begin
    folded = '0;
    for (int i = 0; i < IN_W; i++) folded[i%OUT_W] ^= in_q[i];
  end

  // Drive every output from a register
  always_ff @(posedge clk) begin
    {ld_ready, res_valid, res, hd_valid, hd, eng_start, eng_done, eng_remaining} <= folded;
  end

endmodule
