// Channel loader and corner turn

module alf_chan_loader
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int NUM_ENGINES = int'(CFG.num_engines),
    localparam int NUM_LANES = int'(CFG.num_lanes),
    localparam int ROW_W = $clog2(CFG.k_max / (2 * CFG.num_lanes))
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              grp_valid,
    output logic                              grp_ready,
    input  alf_grp_t                          grp,
    output logic     [       NUM_ENGINES-1:0] ld_valid,
    input  logic     [       NUM_ENGINES-1:0] ld_ready,
    output logic                              ld_sop,
    output logic                              ld_eop,
    output logic     [             ROW_W-1:0] ld_row,
    output logic     [NUM_LANES*STEP_W-1:0] ld_data,
    output alf_job_t                          ld_job
);

endmodule
