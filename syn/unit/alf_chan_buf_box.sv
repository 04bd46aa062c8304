// Channel buffer stand-in for engine timing

module alf_chan_buf
  import alf_pkg::*;
  import alf_engine_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int NUM_LANES = int'(CFG.num_lanes),
    localparam int ROW_W = $clog2(CFG.k_max / (2 * CFG.num_lanes)),
    localparam int DEPTH = int'(CFG.k_max / (4 * CFG.num_lanes)),
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int DATA_W = NUM_LANES * STEP_W,
    localparam int WIN_W = $clog2(NUM_LANES + 1),
    localparam int ITEM_W = 4 * CH_W
) (
    input logic clk,
    input logic rst_n,

    // Loader rows
    input logic              ld_we,
    input logic              ld_slot,
    input logic [ ROW_W-1:0] ld_row,
    input logic [   K_W-1:0] ld_quads,
    input logic [DATA_W-1:0] ld_data,

    // Decode reads at the address stage, one forward and one backward step per cycle
    input logic             rd_en,
    input logic             rd_slot,
    input logic             rd_warm,
    input logic             rd_second,
    input logic             rd_d2,
    input logic [  K_W-1:0] rd_step,
    input logic [  K_W-1:0] blk_steps,
    input logic [  K_W-1:0] blk_quads,
    input logic [WIN_W-1:0] windows,
    input logic [WIN_W-1:0] p_mod_m,

    // Lane inputs at the lane stage, {p1, s} in D1 and {p2, 0} in D2 for both trellis steps
    output logic [NUM_LANES-1:0][ITEM_W-1:0] fwd_item,
    output logic [NUM_LANES-1:0][ITEM_W-1:0] bwd_item
);

  localparam int IN_W = $bits(
      {
        ld_we,
        ld_slot,
        ld_row,
        ld_quads,
        ld_data,
        rd_en,
        rd_slot,
        rd_warm,
        rd_second,
        rd_d2,
        rd_step,
        blk_steps,
        blk_quads,
        windows,
        p_mod_m
      }
  );
  localparam int OUT_W = $bits({fwd_item, bwd_item});

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk(clk),
      .in_bits({
        ld_we,
        ld_slot,
        ld_row,
        ld_quads,
        ld_data,
        rd_en,
        rd_slot,
        rd_warm,
        rd_second,
        rd_d2,
        rd_step,
        blk_steps,
        blk_quads,
        windows,
        p_mod_m
      }),
      .out_bits(out_q)
  );

  assign {fwd_item, bwd_item} = out_q;

endmodule
