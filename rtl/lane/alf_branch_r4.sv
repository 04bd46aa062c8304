// Radix-4 path metrics

module alf_branch_r4
  import alf_pkg::*;
  import alf_lane_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  enable,
    input  logic                                  code_duo,
    input  logic        [          1:0][BM_W-1:0] sum,
    input  logic signed [    SYM_N-1:0][LU_W-1:0] lu,
    input  logic signed [          1:0][CH_W-1:0] lp,
    output logic        [NUM_PATHS-1:0][BM_W-1:0] path_metric
);

  logic [NUM_BRANCHES-1:0][BM_W-1:0] binary_branch;
  logic [NUM_BRANCHES-1:0][BM_W-1:0] duo_branch;
  logic [NUM_BRANCHES-1:0][BM_W-1:0] symbol_value;
  logic [NUM_BRANCHES-1:0][BM_W-1:0] parity_value;

  // Add the one-step metrics of both steps, index {u0, p0, u1, p1}
  always_comb begin
    for (int index = 0; index < NUM_BRANCHES; index++) begin
      binary_branch[index] = step_metric(sum[0], lu[0], lp[0], (index >> 3) & 1, (index >> 2) & 1) +
          step_metric(sum[1], lu[1], lp[1], (index >> 1) & 1, index & 1);
    end
  end

  // Add the symbol value and the parities of every couple edge, index {z, Y, W}. The parity term
  // is a one-step metric with Y in place of u and W in place of p.
  always_comb begin
    for (int index = 0; index < NUM_BRANCHES; index++) begin
      symbol_value[index] = (index >> 2) == 0 ? '0 : BM_W'($signed(lu[(index>>2)-1]));
      parity_value[index] =
          step_metric(sum[0], LU_W'($signed(lp[0])), lp[1], (index >> 1) & 1, index & 1);
      duo_branch[index] = symbol_value[index] + parity_value[index];
    end
  end

  // Route one branch to every path by the mode
  for (genvar path = 0; path < NUM_PATHS; path++) begin : g_path
    localparam int DuoBranch = NUM_CANDIDATES * duo_path_symbol(path) + duo_path_parity(path);
    localparam int BinaryBranch = path_branch(path);
    always_ff @(posedge clk) begin
      if (enable)
        path_metric[path] <= code_duo ? duo_branch[DuoBranch] : binary_branch[BinaryBranch];
    end
  end

endmodule
