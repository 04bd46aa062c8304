// Hard-decision store stand-in for engine timing

module alf_hd_store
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

    // D2 write-back at the extrinsic stage
    input  logic                      wr_en,
    input  logic                      wr_buf,
    input  logic [3:0][          1:0] wr_cls,
    input  logic [3:0][   ADDR_W-1:0] wr_row,
    input  logic [3:0][    WIN_W-1:0] wr_rot,
    input  logic [3:0][NUM_LANES-1:0] wr_bits,
    input  logic                      diff_clear,
    output logic                      stable,

    // Early-termination check of a finished buffer
    input  logic               chk_cfg_load,
    input  logic [CRC_MAX-1:0] chk_poly,
    input  logic [        4:0] chk_len,
    input  logic               chk_req,
    input  logic               chk_buf,
    input  logic [    K_W-1:0] chk_quads,
    input  logic [    K_W-1:0] chk_beats,
    output logic               chk_busy,
    output logic               chk_pass,

    // Output reader
    input  logic           out_init,
    input  logic           out_buf,
    input  logic [K_W-1:0] out_quads,
    input  logic           out_adv,
    output logic           out_grant,
    output logic           out_data_valid,
    output logic [   63:0] out_data
);

  localparam int IN_W = $bits(
      {
        windows,
        wr_en,
        wr_buf,
        wr_cls,
        wr_row,
        wr_rot,
        wr_bits,
        diff_clear,
        chk_cfg_load,
        chk_poly,
        chk_len,
        chk_req,
        chk_buf,
        chk_quads,
        chk_beats,
        out_init,
        out_buf,
        out_quads,
        out_adv
      }
  );
  localparam int OUT_W = $bits({stable, chk_busy, chk_pass, out_grant, out_data_valid, out_data});

  logic [ IN_W-1:0] in_q;
  logic [OUT_W-1:0] folded;

  // Register every input
  always_ff @(posedge clk) begin
    in_q <= {
      windows,
      wr_en,
      wr_buf,
      wr_cls,
      wr_row,
      wr_rot,
      wr_bits,
      diff_clear,
      chk_cfg_load,
      chk_poly,
      chk_len,
      chk_req,
      chk_buf,
      chk_quads,
      chk_beats,
      out_init,
      out_buf,
      out_quads,
      out_adv
    };
  end

  // Fold the registered inputs onto the output width
  always_comb begin
    folded = '0;
    for (int i = 0; i < IN_W; i++) folded[i%OUT_W] ^= in_q[i];
  end

  // Drive every output from a register
  always_ff @(posedge clk) begin
    {stable, chk_busy, chk_pass, out_grant, out_data_valid, out_data} <= folded;
  end

endmodule
