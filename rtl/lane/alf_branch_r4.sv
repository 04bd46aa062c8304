// Radix-4 branch metrics

module alf_branch_r4
  import alf_pkg::*;
  import alf_lane_pkg::*;
(
    input  logic signed [             1:0][LU_W-1:0] lu,
    input  logic signed [             1:0][CH_W-1:0] lp,
    output logic        [NUM_BRANCHES-1:0][BM_W-1:0] branch
);

  logic [1:0][3:0][BM_W-1:0] single;

  // Form the four one-step metrics, index {u, p}
  always_comb begin
    for (int step = 0; step < 2; step++) begin
      single[step][0] = BM_W'($signed(lu[step])) + BM_W'($signed(lp[step]));
      single[step][1] = BM_W'($signed(lu[step]));
      single[step][2] = BM_W'($signed(lp[step]));
      single[step][3] = '0;
    end
  end

  // Add the two steps, index {u0, p0, u1, p1}
  always_comb begin
    for (int index = 0; index < NUM_BRANCHES; index++) begin
      branch[index] = single[0][index>>2] + single[1][index&3];
    end
  end

endmodule
