// Class crossbar and window rotation

module alf_bank_net
  import alf_pkg::*;
#(
    parameter int NUM_LANES = 32,
    parameter int WIDTH = 8,
    parameter bit WRITE = 1'b0,
    localparam int WIN_W = $clog2(NUM_LANES + 1)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic        [WIN_W-1:0]                     windows,
    input  logic                                        in_valid,
    input  logic        [3:0][1:0]                      sel_cls,
    input  logic        [3:0][WIN_W-1:0]                sel_rot,
    input  logic        [3:0][NUM_LANES-1:0][WIDTH-1:0] in_data,
    output logic                                        out_valid,
    output logic        [3:0][NUM_LANES-1:0][WIDTH-1:0] out_data,
    output logic        [3:0]                           out_we
);

endmodule
