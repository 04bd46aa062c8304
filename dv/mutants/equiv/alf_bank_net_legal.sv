// Bank network with legal window counts and rotations

module alf_bank_net_legal
  import alf_pkg::*;
#(
    parameter int NUM_LANES = 32,
    parameter int WIDTH = 8,
    parameter bit WRITE = 1'b0,
    localparam int WIN_W = $clog2(NUM_LANES + 1)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic [WIN_W-1:0]                           windows,
    input  logic                                       in_valid,
    input  logic [      3:0][          1:0]            sel_cls,
    input  logic [      3:0][    WIN_W-1:0]            sel_rot,
    input  logic [      3:0][NUM_LANES-1:0][WIDTH-1:0] in_data,
    output logic                                       out_valid,
    output logic [      3:0][NUM_LANES-1:0][WIDTH-1:0] out_data,
    output logic [      3:0]                           out_we
);

  localparam int NUM_PORTS = 4;

  logic [WIN_W-1:0] legal_windows;
  logic [NUM_PORTS-1:0][WIN_W-1:0] legal_rot;

  // Map out-of-range inputs into the ranges the network asserts
  always_comb begin
    legal_windows = windows;
    if (windows == '0 || 32'(windows) > NUM_LANES) legal_windows = WIN_W'(1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      legal_rot[p] = (sel_rot[p] < legal_windows) ? sel_rot[p] : '0;
    end
  end

  alf_bank_net #(
      .NUM_LANES(NUM_LANES),
      .WIDTH    (WIDTH),
      .WRITE    (WRITE)
  ) u_net (
      .clk      (clk),
      .rst_n    (rst_n),
      .windows  (legal_windows),
      .in_valid (in_valid),
      .sel_cls  (sel_cls),
      .sel_rot  (legal_rot),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_we   (out_we)
  );

endmodule
