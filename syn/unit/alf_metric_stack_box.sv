// Metric stack stand-in for engine timing

module alf_metric_stack
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int NUM_LANES = int'(CFG.num_lanes),
    localparam int DEPTH = int'(CFG.k_max / (4 * CFG.num_lanes)),
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int DATA_W = NUM_LANES * NUM_STATES * SM_W
) (
    input logic           clk,
    input logic           rst_n,
    input logic [K_W-1:0] blk_quads,

    // Push at the metric stage of first-half steps
    input logic              wr_en,
    input logic [   K_W-1:0] wr_row,
    input logic [DATA_W-1:0] wr_data,

    // Pop at the read stage of second-half steps, data one cycle later
    input  logic              rd_en,
    input  logic [   K_W-1:0] rd_row,
    output logic [DATA_W-1:0] rd_data
);

  localparam int IN_W = $bits({blk_quads, wr_en, wr_row, wr_data, rd_en, rd_row});
  localparam int OUT_W = $bits({rd_data});
  localparam int FOLD_W = IN_W > OUT_W ? IN_W : OUT_W;

  logic [ IN_W-1:0] in_q;
  logic [OUT_W-1:0] out_q;
  logic [OUT_W-1:0] folded;

  // Register every input
  always_ff @(posedge clk) begin
    in_q <= {blk_quads, wr_en, wr_row, wr_data, rd_en, rd_row};
  end

  // Fold the registered inputs onto the output width. Each output also takes its neighbour, so that
  // no output register is constant or a copy of another and the logic behind it is kept.
  always_comb begin
    for (int o = 0; o < OUT_W; o++) folded[o] = out_q[(o+1)%OUT_W];
    for (int i = 0; i < FOLD_W; i++) folded[i%OUT_W] ^= in_q[i%IN_W];
  end

  // Drive every output from a register
  always_ff @(posedge clk) begin
    out_q <= folded;
  end

  assign {rd_data} = out_q;

endmodule
