// Scale slice stand-in for depuncturing timing

module alf_rr_scale
  import alf_pkg::*;
  import alf_front_pkg::*;
#(
    parameter int LANES = LLR_PER_BEAT,
    parameter int BASE = 0,
    localparam int LANE_CNT_W = $clog2(LANES + 1)
) (
    input  logic                              clk,
    input  logic                              run,
    input  logic                              load,
    input  logic [           7:0]             load_scale,
    input  logic [     LANES-1:0][COMB_W-1:0] in_value,
    input  logic [    NLLR_W-1:0]             in_count,
    output logic [     LANES-1:0][  CH_W-1:0] out_value,
    output logic [LANE_CNT_W-1:0]             out_clipped,
    output logic [LANE_CNT_W-1:0]             out_nonzero
);

  localparam int IN_W = $bits({run, load, load_scale, in_value, in_count});
  localparam int OUT_W = $bits({out_value, out_clipped, out_nonzero});

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk     (clk),
      .in_bits ({run, load, load_scale, in_value, in_count}),
      .out_bits(out_q)
  );

  assign {out_value, out_clipped, out_nonzero} = out_q;

endmodule
