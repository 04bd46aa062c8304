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

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk     (clk),
      .in_bits ({blk_quads, wr_en, wr_row, wr_data, rd_en, rd_row}),
      .out_bits(out_q)
  );

  assign {rd_data} = out_q;

endmodule
