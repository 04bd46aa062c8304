// Extrinsic memory stand-in for engine timing

module alf_ext_mem
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int NUM_LANES = int'(CFG.num_lanes),
    localparam int DEPTH = int'(CFG.k_max / (4 * CFG.num_lanes)),
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int WIN_W = $clog2(NUM_LANES + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIN_W-1:0] windows,

    // First-half reads at the address stage
    input logic                   rd_en,
    input logic [3:0][       1:0] rd_cls,
    input logic [3:0][ADDR_W-1:0] rd_row,
    input logic [3:0][ WIN_W-1:0] rd_rot,

    // Reuse memory, lane stage for writes and the read stage for second-half reads
    input logic              reuse_we,
    input logic [ADDR_W-1:0] reuse_wr_row,
    input logic              reuse_re,
    input logic [ADDR_W-1:0] reuse_rd_row,
    input logic              lane_mask,
    input logic              lane_second,

    // A-priori values at the lane stage, ports 0 and 1 forward, 2 and 3 backward
    output logic [3:0][NUM_LANES-1:0][EXT_ELEM_W-1:0] apr_data,

    // Write-back at the extrinsic stage
    input logic                                      wr_en,
    input logic [3:0][          1:0]                 wr_cls,
    input logic [3:0][   ADDR_W-1:0]                 wr_row,
    input logic [3:0][    WIN_W-1:0]                 wr_rot,
    input logic [3:0][NUM_LANES-1:0][EXT_ELEM_W-1:0] wr_data,

    // Accesses per class RAM, for checks
    output logic [3:0] cls_rd,
    output logic [3:0] cls_wr
);

  localparam int IN_W = $bits(
      {
        windows,
        rd_en,
        rd_cls,
        rd_row,
        rd_rot,
        reuse_we,
        reuse_wr_row,
        reuse_re,
        reuse_rd_row,
        lane_mask,
        lane_second,
        wr_en,
        wr_cls,
        wr_row,
        wr_rot,
        wr_data
      }
  );
  localparam int OUT_W = $bits({apr_data, cls_rd, cls_wr});

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk(clk),
      .in_bits({
        windows,
        rd_en,
        rd_cls,
        rd_row,
        rd_rot,
        reuse_we,
        reuse_wr_row,
        reuse_re,
        reuse_rd_row,
        lane_mask,
        lane_second,
        wr_en,
        wr_cls,
        wr_row,
        wr_rot,
        wr_data
      }),
      .out_bits(out_q)
  );

  assign {apr_data, cls_rd, cls_wr} = out_q;

endmodule
