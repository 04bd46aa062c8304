// ACS spread proof harness

module alf_acs_spread_formal
  import alf_pkg::*;
  import alf_lane_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter bit DUO = 1'b0,
    parameter int GROUP = 0
) (
    input logic                                   clk,
    input logic                                   load,
    input logic        [NUM_STATES-1:0][SM_W-1:0] init,
    input logic                                   step_valid,
    input logic signed [     SYM_N-1:0][LU_W-1:0] apri,
    input logic signed [           1:0][CH_W-1:0] lp,
    input logic signed [           1:0][CH_W-1:0] ls
);

  localparam distance_t DISTANCE = trellis_distance(BACKWARD, DUO);
  localparam int FARTHEST = NUM_STATES / 2;

  typedef logic [NUM_STATES-1:0][SM_W-1:0] vector_t;

  apri_t lu;
  logic [1:0][BM_W-1:0] sum;
  logic [NUM_PATHS-1:0][BM_W-1:0] path_metric;
  vector_t metric;

  // Form the path metrics as the lane does, registered in every cycle
  always_comb begin
    lu  = symbol_apriori(DUO, apri, ls);
    sum = step_sums(DUO, apri[1:0], lp);
  end

  alf_branch_r4 u_branch (
      .clk        (clk),
      .enable     (1'b1),
      .code_duo   (DUO),
      .sum        (sum),
      .lu         (lu),
      .lp         (lp),
      .path_metric(path_metric)
  );

  alf_acs_r4 #(
      .BACKWARD(BACKWARD)
  ) u_acs (
      .clk        (clk),
      .rst_n      (1'b1),
      .code_duo   (DUO),
      .load       (load),
      .init       (init),
      .step_valid (step_valid),
      .path_metric(path_metric),
      .metric     (metric)
  );

  // Keep the vector and the path metrics of the cycle before
  logic started = 1'b0;
  logic started_q = 1'b0;
  logic stepped = 1'b0;
  vector_t previous;
  logic [NUM_PATHS-1:0][BM_W-1:0] path_q;
  always_ff @(posedge clk) begin
    if (load) started <= 1'b1;
    started_q <= started;
    stepped   <= started && step_valid && !load;
    previous  <= metric;
    path_q    <= path_metric;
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
        if (!close(vector[first], vector[second], pair_spread(DISTANCE, first, second, DUO))) begin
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
              vector[GROUP], vector[second], pair_spread(DISTANCE, GROUP, second, DUO)
          )) begin
        holds = 1'b0;
      end
    end
    return holds;
  endfunction

  // Tell whether a port value lies within a bound
  function automatic logic [LU_W-1:0] channel(logic signed [CH_W-1:0] value);
    return LU_W'(value);
  endfunction

  function automatic logic in_bound(logic [LU_W-1:0] value, int limit);
    return $signed(value) <= $signed(LU_W'(limit)) && $signed(value) >= -$signed(LU_W'(limit));
  endfunction

  // Check the inputs, the start vector and the candidates of state GROUP in the last step. The
  // a-priori values are those of the mode, Lu in binary mode and E in duo-binary mode.
  logic inputs_in_range;
  logic init_settled;
  logic candidates_close;
  logic [NUM_CANDIDATES-1:0][SM_W-1:0] candidate;
  always_comb begin
    inputs_in_range = 1'b1;
    for (int index = 0; index < SYM_N; index++) begin
      if (DUO && !in_bound(apri[index], EXT_MAX)) inputs_in_range = 1'b0;
      if (!DUO && index < 2 && !in_bound(apri[index], LU_MAX)) inputs_in_range = 1'b0;
    end
    for (int step = 0; step < 2; step++) begin
      if (!in_bound(channel(lp[step]), CH_MAX)) inputs_in_range = 1'b0;
      if (!in_bound(channel(ls[step]), CH_MAX)) inputs_in_range = 1'b0;
    end
    init_settled = 1'b1;
    for (int first = 0; first < NUM_STATES; first++) begin
      for (int second = first + 1; second < NUM_STATES; second++) begin
        if (!close(init[first], init[second], SPREAD_SETTLED[DUO])) init_settled = 1'b0;
      end
    end
    for (int rank = 0; rank < NUM_CANDIDATES; rank++) begin
      if (BACKWARD) begin
        candidate[rank] = previous[path_end(NUM_CANDIDATES*GROUP+rank)] +
            SM_W'($signed(path_q[NUM_CANDIDATES*GROUP+rank]));
      end else begin
        candidate[rank] = previous[path_origin(path_into(GROUP, rank))] +
            SM_W'($signed(path_q[path_into(GROUP, rank)]));
      end
    end
    candidates_close = 1'b1;
    for (int first = 0; first < NUM_CANDIDATES; first++) begin
      for (int second = first + 1; second < NUM_CANDIDATES; second++) begin
        if (!close(candidate[first], candidate[second], CANDIDATE_GAP[DUO])) begin
          candidates_close = 1'b0;
        end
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
