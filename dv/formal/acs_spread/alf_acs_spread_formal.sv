// ACS spread proof harness

module alf_acs_spread_formal
  import alf_pkg::*;
  import alf_lane_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter int GROUP = 0
) (
    input logic                                   clk,
    input logic                                   load,
    input logic        [NUM_STATES-1:0][SM_W-1:0] init,
    input logic                                   step_valid,
    input logic signed [           1:0][LU_W-1:0] lu,
    input logic signed [           1:0][CH_W-1:0] lp
);

  localparam distance_t DISTANCE = trellis_distance(BACKWARD);
  localparam int FARTHEST = NUM_STATES / 2;

  typedef logic [NUM_STATES-1:0][SM_W-1:0] vector_t;

  logic [1:0][BM_W-1:0] sum;
  logic [NUM_BRANCHES-1:0][BM_W-1:0] branch;
  vector_t metric;

  // Form the branch metrics as the lane does
  always_comb begin
    for (int step = 0; step < 2; step++) begin
      sum[step] = BM_W'($signed(lu[step])) + BM_W'($signed(lp[step]));
    end
  end

  alf_branch_r4 u_branch (
      .sum   (sum),
      .lu    (lu),
      .lp    (lp),
      .branch(branch)
  );

  alf_acs_r4 #(
      .BACKWARD(BACKWARD)
  ) u_acs (
      .clk       (clk),
      .rst_n     (1'b1),
      .load      (load),
      .init      (init),
      .step_valid(step_valid),
      .branch    (branch),
      .metric    (metric)
  );

  // Keep the vector and the branch metrics of the cycle before
  logic started = 1'b0;
  logic started_q = 1'b0;
  logic stepped = 1'b0;
  vector_t previous;
  logic [NUM_BRANCHES-1:0][BM_W-1:0] branch_q;
  always_ff @(posedge clk) begin
    if (load) started <= 1'b1;
    started_q <= started;
    stepped   <= started && step_valid && !load;
    previous  <= metric;
    branch_q  <= branch;
  end

  // Tell whether the modulo difference of two metrics lies within a bound
  function automatic logic close(logic [SM_W-1:0] first, logic [SM_W-1:0] second, int limit);
    logic [SM_W-1:0] offset;
    offset = second - first;
    return $signed(offset) <= $signed(SM_W'(limit)) && $signed(offset) >= -$signed(SM_W'(limit));
  endfunction

  // Check every state pair of a vector
  function automatic logic bounded(vector_t vector);
    logic holds;
    holds = 1'b1;
    for (int first = 0; first < NUM_STATES; first++) begin
      for (int second = first + 1; second < NUM_STATES; second++) begin
        if (!close(vector[first], vector[second], pair_spread(DISTANCE, first, second))) begin
          holds = 1'b0;
        end
      end
    end
    return holds;
  endfunction

  // Check the pairs of one group, those from state GROUP to the next three states and, from the
  // first half of the states, to the farthest one
  function automatic logic group_bounded(vector_t vector);
    logic holds;
    int   second;
    holds = 1'b1;
    for (int step = 1; step <= FARTHEST; step++) begin
      second = (GROUP + step) % NUM_STATES;
      if ((step < FARTHEST || GROUP < FARTHEST) && !close(
              vector[GROUP], vector[second], pair_spread(DISTANCE, GROUP, second)
          )) begin
        holds = 1'b0;
      end
    end
    return holds;
  endfunction

  // Check the inputs, the start vector and the candidates of state GROUP in the last step
  logic inputs_in_range;
  logic init_settled;
  logic candidates_close;
  logic [NUM_CANDIDATES-1:0][SM_W-1:0] candidate;
  always_comb begin
    inputs_in_range = 1'b1;
    for (int step = 0; step < 2; step++) begin
      if ($signed(lu[step]) > LU_W'(LU_MAX) || $signed(lu[step]) < -LU_W'(LU_MAX)) begin
        inputs_in_range = 1'b0;
      end
      if ($signed(lp[step]) > CH_W'(CH_MAX) || $signed(lp[step]) < -CH_W'(CH_MAX)) begin
        inputs_in_range = 1'b0;
      end
    end
    init_settled = 1'b1;
    for (int first = 0; first < NUM_STATES; first++) begin
      for (int second = first + 1; second < NUM_STATES; second++) begin
        if (!close(init[first], init[second], SPREAD_SETTLED)) init_settled = 1'b0;
      end
    end
    for (int rank = 0; rank < NUM_CANDIDATES; rank++) begin
      if (BACKWARD) begin
        candidate[rank] = previous[path_end(NUM_CANDIDATES*GROUP+rank)] +
            SM_W'($signed(branch_q[path_branch(NUM_CANDIDATES*GROUP+rank)]));
      end else begin
        candidate[rank] = previous[path_origin(path_into(GROUP, rank))] +
            SM_W'($signed(branch_q[path_branch(path_into(GROUP, rank))]));
      end
    end
    candidates_close = 1'b1;
    for (int first = 0; first < NUM_CANDIDATES; first++) begin
      for (int second = first + 1; second < NUM_CANDIDATES; second++) begin
        if (!close(candidate[first], candidate[second], CANDIDATE_GAP)) candidates_close = 1'b0;
      end
    end
  end

  // Take the bound of every pair one cycle late, from the vector before the step, as the tasks of
  // the other groups prove it. Every check is immediate so that it reads the values of its own
  // cycle. With clocked properties the assumption also covered the checked vector, and a wrong
  // select in the unit passed.
  always_comb begin
    assume (inputs_in_range);
    if (load) assume (init_settled);
    if (started_q) assume (bounded(previous));
    if (started) assert (group_bounded(metric));
    if (stepped) assert (candidates_close);
  end

endmodule
