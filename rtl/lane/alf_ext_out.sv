// Scaled extrinsic output

module alf_ext_out
  import alf_pkg::*;
  import alf_lane_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [3:0]            ext_scale,
    input  logic                         in_valid,
    input  logic signed [1:0][LLR_W-1:0] llr,
    input  logic signed [1:0][ LU_W-1:0] lu,
    input  logic signed [1:0][ CH_W-1:0] ls,
    output logic                         out_valid,
    output logic signed [1:0][EXT_W-1:0] ext,
    output logic        [1:0]            hd
);

  localparam int LATENCY = 4;
  localparam logic signed [SUM_W-1:0] SUM_HIGH = SUM_W'(EXT_MAX);
  localparam logic signed [SUM_W-1:0] SUM_LOW = -SUM_W'(EXT_MAX);
  localparam logic signed [EXT_W-1:0] EXT_HIGH = EXT_W'(EXT_MAX);
  localparam logic signed [EXT_W-1:0] EXT_LOW = -EXT_W'(EXT_MAX);

  logic [LATENCY-1:0] valid_pipe;
  logic [1:0][LE_W-1:0] extrinsic;
  logic [1:0][SCALED_W-1:0] scaled;
  logic [1:0][SUM_W-1:0] sum;
  logic [2:0][1:0] hd_pipe;
  logic [1:0][1:0][CH_W-1:0] ls_pipe;

  // Remove the a-priori input
  always_ff @(posedge clk) begin
    for (int step = 0; step < 2; step++) begin
      extrinsic[step]  <= LE_W'($signed(llr[step])) - LE_W'($signed(lu[step]));
      hd_pipe[0][step] <= llr[step][LLR_W-1];
    end
    ls_pipe[0] <= ls;
  end

  // Scale in eighths and add the rounding half
  always_ff @(posedge clk) begin
    for (int step = 0; step < 2; step++) begin
      scaled[step] <= SCALED_W'($signed(extrinsic[step])) * SCALED_W'($signed({1'b0, ext_scale})) +
          SCALED_W'(4);
    end
    hd_pipe[1] <= hd_pipe[0];
    ls_pipe[1] <= ls_pipe[0];
  end

  // Drop three fraction bits and add the systematic value
  always_ff @(posedge clk) begin
    for (int step = 0; step < 2; step++) begin
      sum[step] <= SUM_W'($signed(scaled[step][SCALED_W-1:3])) + SUM_W'($signed(ls_pipe[1][step]));
    end
    hd_pipe[2] <= hd_pipe[1];
  end

  // Saturate to the extrinsic range
  always_ff @(posedge clk) begin
    for (int step = 0; step < 2; step++) begin
      if ($signed(sum[step]) > SUM_HIGH) ext[step] <= EXT_HIGH;
      else if ($signed(sum[step]) < SUM_LOW) ext[step] <= EXT_LOW;
      else ext[step] <= sum[step][EXT_W-1:0];
    end
    hd <= hd_pipe[2];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_pipe[LATENCY-1];

`ifndef SYNTHESIS
  logic ext_in_range;
  always_comb begin
    ext_in_range = 1'b1;
    for (int step = 0; step < 2; step++) begin
      if ($signed(ext[step]) < EXT_LOW) ext_in_range = 1'b0;
    end
  end

  a_ext_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> ext_in_range);
`endif

endmodule
