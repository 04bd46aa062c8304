// Rate recovery LLR scale and clip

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

  localparam int PROD_W = COMB_W + 9;
  localparam int NARROW_W = CH_W + 4;
  localparam int ROUND_W = NARROW_W + 1;
  localparam int CH_MAX = (1 << (CH_W - 1)) - 1;
  localparam logic signed [ROUND_W-1:0] LIMIT_HI = ROUND_W'(CH_MAX);
  localparam logic signed [ROUND_W-1:0] LIMIT_LO = -ROUND_W'(CH_MAX);

  logic [           7:0]               scale;
  logic [     LANES-1:0][  PROD_W-1:0] product_c;
  logic [     LANES-1:0][NARROW_W-1:0] product;
  logic [     LANES-1:0]               wide;
  logic [     LANES-1:0]               negative;
  logic [     LANES-1:0]               keep;
  logic [     LANES-1:0][    CH_W-1:0] value_c;
  logic [     LANES-1:0]               clipped_c;
  logic [     LANES-1:0]               nonzero_c;
  logic [     LANES-1:0]               clipped_q;
  logic [     LANES-1:0]               nonzero_q;
  logic [LANE_CNT_W-1:0]               clipped_pop;
  logic [LANE_CNT_W-1:0]               nonzero_pop;

  // Take the scale of the item entering stage 1, together with its values
  always_ff @(posedge clk) begin
    if (run && load) scale <= load_scale;
  end

  // Multiply by the scale in sixteenths
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      product_c[i] = PROD_W'($signed(in_value[i]) * $signed({1'b0, scale}));
    end
  end

  // Keep the product bits that can round into six bits, and flag a product that clips anyway
  always_ff @(posedge clk) begin
    if (run) begin
      for (int i = 0; i < LANES; i++) begin
        product[i] <= product_c[i][NARROW_W-1:0];
        wide[i] <= (product_c[i][PROD_W-1:NARROW_W-1] != '0) &&
            (product_c[i][PROD_W-1:NARROW_W-1] != '1);
        negative[i] <= product_c[i][PROD_W-1];
        keep[i] <= (NLLR_W'(BASE + i) < in_count);
      end
    end
  end

  // Round half up, clip to six bits and flag
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [ROUND_W-1:0] rounded;
      logic clip;
      rounded = (ROUND_W'($signed(product[i])) + ROUND_W'(8)) >>> 4;
      clip = wide[i] || rounded > LIMIT_HI || rounded < LIMIT_LO;
      if (clip)
        value_c[i] = (wide[i] ? negative[i] : rounded < 0) ? LIMIT_LO[CH_W-1:0] :
          LIMIT_HI[CH_W-1:0];
      else value_c[i] = rounded[CH_W-1:0];
      clipped_c[i] = keep[i] && clip;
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
    for (int i = 0; i < LANES; i++) begin
      clipped_pop = clipped_pop + LANE_CNT_W'(clipped_q[i]);
      nonzero_pop = nonzero_pop + LANE_CNT_W'(nonzero_q[i]);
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
