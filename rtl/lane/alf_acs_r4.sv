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

  localparam int NUM_PAIRS = 6;

  logic [NUM_STATES-1:0][NUM_CANDIDATES-1:0][SM_W-1:0] candidate;
  logic [NUM_STATES-1:0][NUM_PAIRS-1:0][SM_W-1:0] difference;
  logic [NUM_STATES-1:0][NUM_PAIRS-1:0] ahead;
  logic [NUM_STATES-1:0][NUM_CANDIDATES-1:0] winner;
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

  // Compare every pair by modulo subtraction, pairs 01 02 03 12 13 23
  always_comb begin
    for (int state = 0; state < NUM_STATES; state++) begin
      difference[state][0] = candidate[state][0] - candidate[state][1];
      difference[state][1] = candidate[state][0] - candidate[state][2];
      difference[state][2] = candidate[state][0] - candidate[state][3];
      difference[state][3] = candidate[state][1] - candidate[state][2];
      difference[state][4] = candidate[state][1] - candidate[state][3];
      difference[state][5] = candidate[state][2] - candidate[state][3];
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        ahead[state][pair] = !difference[state][pair][SM_W-1];
      end
    end
  end

  // Select the largest candidate, the lower rank on a tie
  always_comb begin
    for (int state = 0; state < NUM_STATES; state++) begin
      winner[state][0]   = ahead[state][0] & ahead[state][1] & ahead[state][2];
      winner[state][1]   = !ahead[state][0] & ahead[state][3] & ahead[state][4];
      winner[state][2]   = !ahead[state][1] & !ahead[state][3] & ahead[state][5];
      winner[state][3]   = !ahead[state][2] & !ahead[state][4] & !ahead[state][5];
      metric_next[state] = '0;
      for (int rank = 0; rank < NUM_CANDIDATES; rank++) begin
        metric_next[state] |= {SM_W{winner[state][rank]}} & candidate[state][rank];
      end
    end
  end

  // Load a window start ahead of its first step. A load in the cycle of a step ends the previous
  // recursion without its last metric, which the lane never shows.
  always_ff @(posedge clk) begin
    if (load) metric <= init;
    else if (step_valid) metric <= metric_next;
  end

`ifndef SYNTHESIS
`ifndef FORMAL
  localparam logic signed [SM_W-1:0] GAP_HIGH = SM_W'(CANDIDATE_GAP);
  localparam logic signed [SM_W-1:0] GAP_LOW = -SM_W'(CANDIDATE_GAP);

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
  logic winners_onehot;
  logic candidates_close;
  logic init_settled;
  logic metric_first_bound;
  logic metric_settled_bound;
  logic metric_pair_bound;
  logic [SM_W-1:0] pair_offset;
  always_comb begin
    winners_onehot   = 1'b1;
    candidates_close = 1'b1;
    for (int state = 0; state < NUM_STATES; state++) begin
      if (!$onehot(winner[state])) winners_onehot = 1'b0;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        if ($signed(
                difference[state][pair]
            ) > GAP_HIGH || $signed(
                difference[state][pair]
            ) < GAP_LOW) begin
          candidates_close = 1'b0;
        end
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

  a_winner_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> winners_onehot);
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
