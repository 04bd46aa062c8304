// Rate recovery LLR scale and clip

module alf_rr_scale
  import alf_pkg::*;
  import alf_front_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  run,
    input  logic [LLR_PER_BEAT-1:0][LLR_IN_W-1:0] in_llr,
    input  logic [      NLLR_W-1:0]               in_llrs,
    input  logic [             7:0]               in_scale,
    output logic [LLR_PER_BEAT-1:0][    CH_W-1:0] out_value,
    output logic [      NLLR_W-1:0]               out_clipped,
    output logic [      NLLR_W-1:0]               out_nonzero
);

  localparam int PROD_W = LLR_IN_W + 9;
  localparam int CH_MAX = (1 << (CH_W - 1)) - 1;
  localparam logic signed [PROD_W-1:0] LIMIT_HI = PROD_W'(CH_MAX);
  localparam logic signed [PROD_W-1:0] LIMIT_LO = -PROD_W'(CH_MAX);

  logic [LLR_PER_BEAT-1:0][PROD_W-1:0] product;
  logic [LLR_PER_BEAT-1:0]             keep;
  logic [LLR_PER_BEAT-1:0][  CH_W-1:0] value_c;
  logic [LLR_PER_BEAT-1:0]             clipped_c;
  logic [LLR_PER_BEAT-1:0]             nonzero_c;
  logic [LLR_PER_BEAT-1:0]             clipped_q;
  logic [LLR_PER_BEAT-1:0]             nonzero_q;
  logic [      NLLR_W-1:0]             clipped_pop;
  logic [      NLLR_W-1:0]             nonzero_pop;

  // Multiply by the scale in sixteenths
  always_ff @(posedge clk) begin
    if (run) begin
      for (int i = 0; i < LLR_PER_BEAT; i++) begin
        product[i] <= PROD_W'($signed(in_llr[i]) * $signed({1'b0, in_scale}));
        keep[i] <= (NLLR_W'(i) < in_llrs);
      end
    end
  end

  // Round half up, clip to six bits and flag
  always_comb begin
    for (int i = 0; i < LLR_PER_BEAT; i++) begin
      logic signed [PROD_W-1:0] rounded;
      rounded = ($signed(product[i]) + PROD_W'(8)) >>> 4;
      if (rounded > LIMIT_HI) value_c[i] = LIMIT_HI[CH_W-1:0];
      else if (rounded < LIMIT_LO) value_c[i] = LIMIT_LO[CH_W-1:0];
      else value_c[i] = rounded[CH_W-1:0];
      clipped_c[i] = keep[i] && (rounded > LIMIT_HI || rounded < LIMIT_LO);
      nonzero_c[i] = keep[i] && (value_c[i] != '0);
      if (!keep[i]) value_c[i] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (run) begin
      out_value <= value_c;
      clipped_q <= clipped_c;
      nonzero_q <= nonzero_c;
    end
  end

  // Count flags of the beat
  always_comb begin
    clipped_pop = '0;
    nonzero_pop = '0;
    for (int i = 0; i < LLR_PER_BEAT; i++) begin
      clipped_pop = clipped_pop + NLLR_W'(clipped_q[i]);
      nonzero_pop = nonzero_pop + NLLR_W'(nonzero_q[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (run) begin
      out_clipped <= clipped_pop;
      out_nonzero <= nonzero_pop;
    end
  end

`ifndef SYNTHESIS
  a_clipped_nonzero :
  assert property (@(posedge clk) (clipped_c & ~nonzero_c) == '0);
`endif

endmodule
