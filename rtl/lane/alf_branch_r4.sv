// Radix-4 branch metrics

module alf_branch_r4
  import alf_pkg::*;
  import alf_lane_pkg::*;
(
    input  logic        [             1:0][BM_W-1:0] sum,
    input  logic signed [             1:0][LU_W-1:0] lu,
    input  logic signed [             1:0][CH_W-1:0] lp,
    output logic        [NUM_BRANCHES-1:0][BM_W-1:0] branch
);

  // Add the one-step metrics of both steps, index {u0, p0, u1, p1}
  always_comb begin
    for (int index = 0; index < NUM_BRANCHES; index++) begin
      branch[index] = step_metric(sum[0], lu[0], lp[0], (index >> 3) & 1, (index >> 2) & 1) +
          step_metric(sum[1], lu[1], lp[1], (index >> 1) & 1, index & 1);
    end
  end

endmodule
