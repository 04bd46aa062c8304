// Boundary store stand-in for engine timing

module alf_boundary
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int NUM_LANES = int'(CFG.num_lanes),
    localparam int WIN_W = $clog2(NUM_LANES + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIN_W-1:0] windows,

    // Metrics at the warm-up start points of the neighbouring windows
    input logic                                           capture,
    input logic                                           capture_d2,
    input logic [    WIN_W-1:0]                           capture_shift,
    input logic [NUM_LANES-1:0][NUM_STATES-1:0][SM_W-1:0] fwd_capt,
    input logic [NUM_LANES-1:0][NUM_STATES-1:0][SM_W-1:0] bwd_capt,

    // Start metrics of the next half-iteration of a constituent
    input  logic                                           sel_d2,
    input  logic                                           sel_zero,
    output logic [NUM_LANES-1:0][NUM_STATES-1:0][SM_W-1:0] fwd_init,
    output logic [NUM_LANES-1:0][NUM_STATES-1:0][SM_W-1:0] bwd_init,
    output logic                                           busy
);

  localparam int IN_W = $bits(
      {windows, capture, capture_d2, capture_shift, fwd_capt, bwd_capt, sel_d2, sel_zero}
  );
  localparam int OUT_W = $bits({fwd_init, bwd_init, busy});

  logic [ IN_W-1:0] in_q;
  logic [OUT_W-1:0] folded;

  // Register every input
  always_ff @(posedge clk) begin
    in_q <= {windows, capture, capture_d2, capture_shift, fwd_capt, bwd_capt, sel_d2, sel_zero};
  end

  // Fold the registered inputs onto the output width
  always_comb begin
    folded = '0;
    for (int i = 0; i < IN_W; i++) folded[i%OUT_W] ^= in_q[i];
  end

  // Drive every output from a register
  always_ff @(posedge clk) begin
    {fwd_init, bwd_init, busy} <= folded;
  end

endmodule
