// Radix-4 add-compare-select

module alf_acs_r4
  import alf_pkg::*;
  import alf_lane_pkg::*;
#(
    parameter bit BACKWARD = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            code_duo,
    input  logic                            load,
    input  logic [NUM_STATES-1:0][SM_W-1:0] init,
    input  logic                            step_valid,
    input  logic [ NUM_PATHS-1:0][BM_W-1:0] path_metric,
    output logic [NUM_STATES-1:0][SM_W-1:0] metric
);

  logic [NUM_STATES-1:0][NUM_CANDIDATES-1:0][SM_W-1:0] candidate;
  logic [NUM_STATES-1:0][1:0][SM_W-1:0] pair_best;
  logic [NUM_STATES-1:0][SM_W-1:0] metric_next;

  // Add path metrics to the source metrics
  for (genvar state = 0; state < NUM_STATES; state++) begin : g_state
    for (genvar rank = 0; rank < NUM_CANDIDATES; rank++) begin : g_candidate
      localparam int Path = BACKWARD ? NUM_CANDIDATES * state + rank : path_into(state, rank);
      localparam int Source = BACKWARD ? path_end(Path) : path_origin(Path);
      assign candidate[state][rank] = metric[Source] + SM_W'($signed(path_metric[Path]));
    end
  end

  // Compare the candidates in pairs 01 and 23, then the two winners, by modulo subtraction
  always_comb begin
    for (int state = 0; state < NUM_STATES; state++) begin
      for (int pair = 0; pair < 2; pair++) begin
        pair_best[state][pair] = ahead(candidate[state][2*pair], candidate[state][2*pair+1]) ?
            candidate[state][2*pair] : candidate[state][2*pair+1];
      end
      metric_next[state] = ahead(pair_best[state][0], pair_best[state][1]) ? pair_best[state][0] :
          pair_best[state][1];
    end
  end

  function automatic logic ahead(logic [SM_W-1:0] first, logic [SM_W-1:0] second);
    logic [SM_W-1:0] difference;
    difference = first - second;
    return !difference[SM_W-1];
  endfunction

  // Load a window start ahead of its first step. A load in the cycle of a step ends the previous
  // recursion without its last metric, which the lane never shows.
  always_ff @(posedge clk) begin
    if (load) metric <= init;
    else if (step_valid) metric <= metric_next;
  end

`ifndef SYNTHESIS
`ifndef FORMAL
  // Check a modulo vector spread pair by pair
  function automatic logic spread_within(logic [NUM_STATES-1:0][SM_W-1:0] vector, int limit);
    logic [SM_W-1:0] offset;
    logic bounded;
    bounded = 1'b1;
    for (int first = 0; first < NUM_STATES; first++) begin
      for (int second = first + 1; second < NUM_STATES; second++) begin
        offset = vector[first] - vector[second];
        if (int'($signed(offset)) > limit || int'($signed(offset)) < -limit) bounded = 1'b0;
      end
    end
    return bounded;
  endfunction

  typedef enum logic [1:0] {
    METRIC_UNKNOWN,
    METRIC_START,
    METRIC_FIRST,
    METRIC_SETTLED
  } metric_phase_e;

  localparam distance_t DISTANCE[MODES] = '{
      trellis_distance(BACKWARD, 1'b0),
      trellis_distance(BACKWARD, 1'b1)
  };

  // Track what the metric register holds and in which mode
  metric_phase_e phase;
  logic metric_duo;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= METRIC_UNKNOWN;
    else if (load) phase <= METRIC_START;
    else if (step_valid && phase == METRIC_START) phase <= METRIC_FIRST;
    else if (step_valid && phase == METRIC_FIRST) phase <= METRIC_SETTLED;
  end

  always_ff @(posedge clk) begin
    if (load) metric_duo <= code_duo;
  end

  // Check the spread of the path metrics of a step
  logic branch_close;
  int   path_high;
  int   path_low;
  always_comb begin
    path_high = int'($signed(path_metric[0]));
    path_low  = path_high;
    for (int path = 1; path < NUM_PATHS; path++) begin
      if (int'($signed(path_metric[path])) > path_high)
        path_high = int'($signed(path_metric[path]));
      if (int'($signed(path_metric[path])) < path_low) path_low = int'($signed(path_metric[path]));
    end
    branch_close = phase == METRIC_UNKNOWN || path_high - path_low <= BRANCH_SPREAD[metric_duo];
  end

  // Check the comparison preconditions and the metric bounds
  logic next_largest;
  logic candidates_close;
  logic init_settled;
  logic metric_first_bound;
  logic metric_settled_bound;
  logic metric_pair_bound;
  logic [SM_W-1:0] gap;
  logic [SM_W-1:0] pair_offset;
  int pair_limit;
  always_comb begin
    next_largest = 1'b1;
    candidates_close = 1'b1;
    for (int state = 0; state < NUM_STATES; state++) begin
      for (int rank = 0; rank < NUM_CANDIDATES; rank++) begin
        gap = metric_next[state] - candidate[state][rank];
        if ($signed(gap) < 0) next_largest = 1'b0;
        if (int'($signed(gap)) > CANDIDATE_GAP[metric_duo]) candidates_close = 1'b0;
      end
    end
    init_settled = spread_within(init, SPREAD_SETTLED[code_duo]);
    metric_first_bound = phase != METRIC_FIRST || spread_within(metric, SPREAD_FIRST[metric_duo]);
    metric_settled_bound = (phase != METRIC_START && phase != METRIC_SETTLED) ||
        spread_within(metric, SPREAD_SETTLED[metric_duo]);
    metric_pair_bound = 1'b1;
    for (int first = 0; first < NUM_STATES; first++) begin
      for (int second = 0; second < NUM_STATES; second++) begin
        pair_offset = metric[second] - metric[first];
        pair_limit  = pair_spread(DISTANCE[metric_duo], first, second, metric_duo);
        if (int'($signed(
                pair_offset
            )) > pair_limit || int'($signed(
                pair_offset
            )) < -pair_limit) begin
          metric_pair_bound = 1'b0;
        end
      end
    end
    if (phase == METRIC_UNKNOWN) metric_pair_bound = 1'b1;
  end

  a_next_largest :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> next_largest);
  a_branch_close :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> branch_close);
  a_candidates_close :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> candidates_close);
  a_init_settled :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> init_settled);
  a_metric_first_bound :
  assert property (@(posedge clk) disable iff (!rst_n) metric_first_bound);
  a_metric_settled_bound :
  assert property (@(posedge clk) disable iff (!rst_n) metric_settled_bound);
  a_metric_pair_bound :
  assert property (@(posedge clk) disable iff (!rst_n) metric_pair_bound);
`endif
`endif

endmodule
