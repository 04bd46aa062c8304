// Radix-4 SISO lane

module alf_siso_lane
  import alf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [3:0] ext_scale,

    // Forward recursion, one radix-4 step per cycle
    input  logic                                      fwd_valid,
    input  logic                                      fwd_first,
    input  logic        [NUM_STATES-1:0][SM_W-1:0]    fwd_init,
    input  logic signed [1:0][LU_W-1:0]               fwd_lu,
    input  logic signed [1:0][CH_W-1:0]               fwd_lp,
    input  logic signed [1:0][CH_W-1:0]               fwd_ls,
    input  logic                                      fwd_emit,
    input  logic        [NUM_STATES-1:0][SM_W-1:0]    fwd_peer,
    output logic        [NUM_STATES-1:0][SM_W-1:0]    fwd_metric,
    output logic                                      fwd_out_valid,
    output logic signed [1:0][EXT_W-1:0]              fwd_ext,
    output logic        [1:0]                         fwd_hd,

    // Backward recursion, one radix-4 step per cycle
    input  logic                                      bwd_valid,
    input  logic                                      bwd_first,
    input  logic        [NUM_STATES-1:0][SM_W-1:0]    bwd_init,
    input  logic signed [1:0][LU_W-1:0]               bwd_lu,
    input  logic signed [1:0][CH_W-1:0]               bwd_lp,
    input  logic signed [1:0][CH_W-1:0]               bwd_ls,
    input  logic                                      bwd_emit,
    input  logic        [NUM_STATES-1:0][SM_W-1:0]    bwd_peer,
    output logic        [NUM_STATES-1:0][SM_W-1:0]    bwd_metric,
    output logic                                      bwd_out_valid,
    output logic signed [1:0][EXT_W-1:0]              bwd_ext,
    output logic        [1:0]                         bwd_hd
);

endmodule
