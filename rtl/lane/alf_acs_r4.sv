// Radix-4 add-compare-select

module alf_acs_r4
  import alf_pkg::*;
  import alf_lane_pkg::*;
#(
    parameter bit BACKWARD = 1'b0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              load,
    input  logic [  NUM_STATES-1:0][SM_W-1:0] init,
    input  logic                              step_valid,
    input  logic [NUM_BRANCHES-1:0][BM_W-1:0] branch,
    output logic [  NUM_STATES-1:0][SM_W-1:0] metric
);

  logic [NUM_STATES-1:0][NUM_CANDIDATES-1:0][SM_W-1:0] candidate;
  logic [NUM_STATES-1:0][1:0][SM_W-1:0] pair_best;
  logic [NUM_STATES-1:0][SM_W-1:0] metric_next;

  // Add branch metrics to the source metrics
  for (genvar state = 0; state < NUM_STATES; state++) begin : g_state
    for (genvar rank = 0; rank < NUM_CANDIDATES; rank++) begin : g_candidate
      localparam int Path = BACKWARD ? NUM_CANDIDATES * state + rank : path_into(state, rank);
      localparam int Source = BACKWARD ? path_end(Path) : path_origin(Path);
      localparam int Branch = path_branch(Path);
      assign candidate[state][rank] = metric[Source] + SM_W'($signed(branch[Branch]));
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
  localparam logic signed [SM_W-1:0] GAP_HIGH = SM_W'(CANDIDATE_GAP);

  // Check a modulo vector spread pair by pair
  function automatic logic spread_within(logic [NUM_STATES-1:0][SM_W-1:0] vector,
                                         logic signed [SM_W-1:0] limit);
    logic [SM_W-1:0] offset;
    logic bounded;
    bounded = 1'b1;
    for (int first = 0; first < NUM_STATES; first++) begin
      for (int second = first + 1; second < NUM_STATES; second++) begin
        offset = vector[first] - vector[second];
        if ($signed(offset) > limit || $signed(offset) < -limit) bounded = 1'b0;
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

  localparam distance_t DISTANCE = trellis_distance(BACKWARD);

  // Track what the metric register holds
  metric_phase_e phase;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= METRIC_UNKNOWN;
    else if (load) phase <= METRIC_START;
    else if (step_valid && phase == METRIC_START) phase <= METRIC_FIRST;
    else if (step_valid && phase == METRIC_FIRST) phase <= METRIC_SETTLED;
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
  always_comb begin
    next_largest = 1'b1;
    candidates_close = 1'b1;
    for (int state = 0; state < NUM_STATES; state++) begin
      for (int rank = 0; rank < NUM_CANDIDATES; rank++) begin
        gap = metric_next[state] - candidate[state][rank];
        if ($signed(gap) < 0) next_largest = 1'b0;
        if ($signed(gap) > GAP_HIGH) candidates_close = 1'b0;
      end
    end
    init_settled = spread_within(init, SM_W'(SPREAD_SETTLED));
    metric_first_bound = phase != METRIC_FIRST || spread_within(metric, SM_W'(SPREAD_FIRST));
    metric_settled_bound = (phase != METRIC_START && phase != METRIC_SETTLED) ||
        spread_within(metric, SM_W'(SPREAD_SETTLED));
    metric_pair_bound = 1'b1;
    for (int first = 0; first < NUM_STATES; first++) begin
      for (int second = 0; second < NUM_STATES; second++) begin
        pair_offset = metric[second] - metric[first];
        if (int'($signed(
                pair_offset
            )) > pair_spread(
                DISTANCE, first, second
            ) || int'($signed(
                pair_offset
            )) < -pair_spread(
                DISTANCE, first, second
            )) begin
          metric_pair_bound = 1'b0;
        end
      end
    end
    if (phase == METRIC_UNKNOWN) metric_pair_bound = 1'b1;
  end

  a_next_largest :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> next_largest);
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
