// Register box core

module alf_box_core #(
    parameter int IN_W  = 1,
    parameter int OUT_W = 1
) (
    input  logic             clk,
    input  logic [ IN_W-1:0] in_bits,
    output logic [OUT_W-1:0] out_bits
);

  localparam int FOLD_W = IN_W > OUT_W ? IN_W : OUT_W;

  logic [ IN_W-1:0] in_q;
  logic [OUT_W-1:0] folded;

  // Register every input
  always_ff @(posedge clk) begin
    in_q <= in_bits;
  end

  // Fold the registered inputs onto the output width. Each output also takes its neighbour, so that
  // no output register is constant or a copy of another and the logic behind it is kept.
  always_comb begin
    for (int o = 0; o < OUT_W; o++) folded[o] = out_bits[(o+1)%OUT_W];
    for (int i = 0; i < FOLD_W; i++) folded[i%OUT_W] ^= in_q[i%IN_W];
  end

  // Drive every output from a register
  always_ff @(posedge clk) begin
    out_bits <= folded;
  end

endmodule
