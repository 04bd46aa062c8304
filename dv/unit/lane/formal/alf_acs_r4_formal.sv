// ACS spread proof harness

module alf_acs_r4_formal
  import alf_pkg::*;
  import alf_lane_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    // verilator lint_off UNUSEDPARAM
    // Selects the assertion group of one proof task, so simulation checks every group
    parameter int CHECK = 0
    // verilator lint_on UNUSEDPARAM
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   step_first,
    input logic signed [NUM_STATES-1:0][    13:0] init_exact,
    input logic signed [           1:0][LU_W-1:0] lu,
    input logic signed [           1:0][CH_W-1:0] lp
);

  localparam int EXACT_W = 14;
  localparam int HALF_RANGE = 2 ** (SM_W - 1);

  typedef logic signed [EXACT_W-1:0] exact_t;

  localparam exact_t FIRST_LIMIT = EXACT_W'(SPREAD_FIRST);

  logic [NUM_BRANCHES-1:0][BM_W-1:0] branch;
  logic [  NUM_STATES-1:0][SM_W-1:0] metric_in;
  logic [  NUM_STATES-1:0][SM_W-1:0] metric;
  logic [  NUM_STATES-1:0][SM_W-1:0] init;

  // Present the low bits of an exact start vector
  always_comb begin
    for (int state = 0; state < NUM_STATES; state++) init[state] = init_exact[state][SM_W-1:0];
  end

  // Design under proof, stepping every cycle
  alf_branch_r4 u_branch (
      .lu    (lu),
      .lp    (lp),
      .branch(branch)
  );

  alf_acs_r4 #(
      .BACKWARD(BACKWARD)
  ) u_acs (
      .clk       (clk),
      .rst_n     (rst_n),
      .step_valid(1'b1),
      .step_first(step_first),
      .init      (init),
      .branch    (branch),
      .metric_in (metric_in),
      .metric    (metric)
  );

  // Exact metrics whose low bits are the modulo metrics
  exact_t shadow[NUM_STATES];
  exact_t start[NUM_STATES];
  exact_t candidate[NUM_STATES][NUM_CANDIDATES];
  exact_t best[NUM_STATES];
  logic [1:0] steps;

  function automatic exact_t offset_of(logic [SM_W-1:0] value, logic [SM_W-1:0] base);
    logic [SM_W-1:0] offset;
    offset = value - base;
    return EXACT_W'($signed(offset));
  endfunction

  function automatic exact_t branch_exact(int path);
    int u0;
    int u1;
    int p0;
    int p1;
    exact_t sum;
    u0  = (path >> 1) & 1;
    u1  = path & 1;
    p0  = trellis_parity(path_origin(path), u0);
    p1  = trellis_parity(path_middle(path), u1);
    sum = '0;
    if (u0 == 0) sum += EXACT_W'($signed(lu[0]));
    if (p0 == 0) sum += EXACT_W'($signed(lp[0]));
    if (u1 == 0) sum += EXACT_W'($signed(lu[1]));
    if (p1 == 0) sum += EXACT_W'($signed(lp[1]));
    return sum;
  endfunction

  // Start a window from the exact vector
  always_comb begin
    for (int state = 0; state < NUM_STATES; state++) begin
      start[state] = step_first ? init_exact[state] : shadow[state];
    end
  end

  // Run the recursion on exact integers
  always_comb begin
    for (int state = 0; state < NUM_STATES; state++) begin
      for (int rank = 0; rank < NUM_CANDIDATES; rank++) begin
        if (BACKWARD) begin
          candidate[state][rank] = start[path_end(NUM_CANDIDATES*state+rank)] +
              EXACT_W'($signed(branch[path_branch(NUM_CANDIDATES*state+rank)]));
        end else begin
          candidate[state][rank] = start[path_origin(path_into(state, rank))] +
              EXACT_W'($signed(branch[path_branch(path_into(state, rank))]));
        end
      end
      best[state] = candidate[state][0];
      for (int rank = 1; rank < NUM_CANDIDATES; rank++) begin
        if (candidate[state][rank] > best[state]) best[state] = candidate[state][rank];
      end
    end
  end

  always_ff @(posedge clk) begin
    shadow <= best;
  end

  // Count steps since the last first step, saturating at two
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) steps <= 2'd0;
    else if (step_first) steps <= 2'd1;
    else if (steps != 2'd0) steps <= 2'd2;
  end

  // Check an exact vector spread pair by pair
  function automatic logic spread_within(exact_t vector[NUM_STATES], exact_t limit);
    logic bounded;
    bounded = 1'b1;
    for (int first = 0; first < NUM_STATES; first++) begin
      for (int second = first + 1; second < NUM_STATES; second++) begin
        if (vector[first] - vector[second] > limit || vector[second] - vector[first] > limit) begin
          bounded = 1'b0;
        end
      end
    end
    return bounded;
  endfunction

  // Property terms
  logic inputs_in_range;
  logic init_settled;
  logic branch_matches;
  logic candidates_exact_close;
  logic metric_matches;
  logic start_matches;
  logic spread_first;
  logic spread_settled;
  exact_t init_vector[NUM_STATES];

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
    // Keep the start vector near one modulo period so that no exact difference overflows
    init_settled = 1'b1;
    for (int state = 0; state < NUM_STATES; state++) begin
      init_vector[state] = init_exact[state];
      if ($signed(
              init_exact[state]
          ) < -EXACT_W'(HALF_RANGE / 2) || $signed(
              init_exact[state]
          ) >= EXACT_W'(2 ** SM_W + HALF_RANGE / 2)) begin
        init_settled = 1'b0;
      end
    end
    if (!spread_within(init_vector, EXACT_W'(SPREAD_SETTLED))) init_settled = 1'b0;
  end

  always_comb begin
    branch_matches = 1'b1;
    for (int path = 0; path < NUM_PATHS; path++) begin
      if (EXACT_W'($signed(branch[path_branch(path)])) != branch_exact(path)) begin
        branch_matches = 1'b0;
      end
    end
  end

  always_comb begin
    candidates_exact_close = 1'b1;
    for (int state = 0; state < NUM_STATES; state++) begin
      for (int first = 0; first < NUM_CANDIDATES; first++) begin
        for (int second = first + 1; second < NUM_CANDIDATES; second++) begin
          if (candidate[state][first] - candidate[state][second] >= EXACT_W'(HALF_RANGE) ||
              candidate[state][second] - candidate[state][first] >= EXACT_W'(HALF_RANGE)) begin
            candidates_exact_close = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    metric_matches = 1'b1;
    start_matches  = 1'b1;
    for (int state = 0; state < NUM_STATES; state++) begin
      if (metric[state] != shadow[state][SM_W-1:0]) metric_matches = 1'b0;
      if (metric_in[state] != start[state][SM_W-1:0]) start_matches = 1'b0;
    end
    spread_first   = spread_within(shadow, EXACT_W'(SPREAD_FIRST));
    spread_settled = spread_within(shadow, EXACT_W'(SPREAD_SETTLED));
  end

  // Branch metrics of the previous step
  logic [NUM_BRANCHES-1:0][BM_W-1:0] branch_previous;
  always_ff @(posedge clk) branch_previous <= branch;

  function automatic exact_t branch_value(logic [NUM_BRANCHES-1:0][BM_W-1:0] metrics, int index);
    return EXACT_W'($signed(metrics[index]));
  endfunction

  // State reached from `state` by the low `count` bits of `inputs`, first input in bit count-1
  function automatic int walk(int state, int inputs, int count);
    int current;
    current = state;
    for (int step = count - 1; step >= 0; step--)
    current = trellis_next(current, (inputs >> step) & 1);
    return current;
  endfunction

  // Branch index of the radix-4 step from `state` with inputs {u0, u1}
  function automatic int step_branch(int state, int inputs);
    return path_branch(NUM_CANDIDATES * state + inputs);
  endfunction

  // Every candidate stays below the best, and candidates of two states stay close from a settled start
  logic best_dominates;
  logic best_chosen;
  logic candidates_cross;
  logic next_first;
  logic next_settled;
  logic chosen;
  exact_t best_vector[NUM_STATES];
  always_comb begin
    best_dominates   = 1'b1;
    best_chosen      = 1'b1;
    candidates_cross = 1'b1;
    for (int state = 0; state < NUM_STATES; state++) begin
      chosen = 1'b0;
      for (int rank = 0; rank < NUM_CANDIDATES; rank++) begin
        if (candidate[state][rank] == best[state]) chosen = 1'b1;
      end
      if (!chosen) best_chosen = 1'b0;
      best_vector[state] = best[state];
      for (int rank = 0; rank < NUM_CANDIDATES; rank++) begin
        if (candidate[state][rank] > best[state]) best_dominates = 1'b0;
        for (int other = 0; other < NUM_STATES; other++) begin
          for (int other_rank = 0; other_rank < NUM_CANDIDATES; other_rank++) begin
            if (candidate[state][rank] - candidate[other][other_rank] > FIRST_LIMIT) begin
              candidates_cross = 1'b0;
            end
          end
        end
      end
    end
    next_first   = spread_within(best_vector, FIRST_LIMIT);
    next_settled = spread_within(best_vector, EXACT_W'(SPREAD_SETTLED));
  end

  // Any two-step path into one state has a rival into any other state that shares one trellis
  // step with it and differs only over the other three, so the rival loses at most 3 * 189
  logic rivals_close;
  always_comb begin
    int origin;
    int rival_inputs;
    int shared;
    exact_t own;
    exact_t rival;
    rivals_close = 1'b1;
    for (int state = 0; state < NUM_STATES; state++) begin
      for (int inputs = 0; inputs < 16; inputs++) begin
        for (int target = 0; target < NUM_STATES; target++) begin
          if (!BACKWARD) begin
            // Forward: keep the first trellis step, previous radix-4 step first
            origin = state;
            rival_inputs = inputs;
            for (int tail = 0; tail < 8; tail++) begin
              if (walk(origin, (inputs & 8) | tail, 4) == target)
                rival_inputs = (inputs & 8) | tail;
            end
            own = branch_value(branch_previous, step_branch(origin, inputs >> 2)) +
                branch_value(branch, step_branch(walk(origin, inputs >> 2, 2), inputs & 3));
            rival = branch_value(branch_previous, step_branch(origin, rival_inputs >> 2)) +
                branch_value(branch,
                             step_branch(walk(origin, rival_inputs >> 2, 2), rival_inputs & 3));
          end else begin
            // Backward: keep the last trellis step, current radix-4 step first
            shared = walk(state, inputs >> 1, 3);
            rival_inputs = inputs;
            for (int head = 0; head < 8; head++) begin
              if (walk(target, head, 3) == shared) rival_inputs = (head << 1) | (inputs & 1);
            end
            own = branch_value(branch, step_branch(state, inputs >> 2)) +
                branch_value(branch_previous, step_branch(walk(state, inputs >> 2, 2), inputs & 3));
            rival = branch_value(branch, step_branch(target, rival_inputs >> 2)) + branch_value(
                branch_previous, step_branch(walk(target, rival_inputs >> 2, 2), rival_inputs & 3));
          end
          if (own - rival > EXACT_W'(SPREAD_SETTLED)) rivals_close = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  // Hold reset in the first cycle
  logic initial_cycle = 1'b1;
  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
    assume (inputs_in_range);
    if (step_first) assume (init_settled);
    // Lemmas proven by one task are assumed by the tasks after it: 0, then 1, then 2 and 3
    if (CHECK == 0) begin
      if (rst_n && (steps != 2'd0 || step_first)) begin
        assert (best_dominates);
        assert (best_chosen);
      end
      if (rst_n && step_first) assert (candidates_cross);
      if (rst_n && steps != 2'd0 && !step_first) assert (rivals_close);
    end else begin
      if (rst_n && (steps != 2'd0 || step_first)) begin
        assume (best_dominates);
        assume (best_chosen);
      end
      if (rst_n && step_first) assume (candidates_cross);
      if (rst_n && steps != 2'd0 && !step_first) assume (rivals_close);
    end
    if (CHECK == 1) begin
      if (rst_n && step_first) assert (next_first);
      if (rst_n && steps != 2'd0 && !step_first) assert (next_settled);
    end else if (CHECK > 1) begin
      if (rst_n && step_first) assume (next_first);
      if (rst_n && steps != 2'd0 && !step_first) assume (next_settled);
    end
    if (CHECK == 2) begin
      assert (branch_matches);
      if (rst_n && (steps != 2'd0 || step_first)) assert (candidates_exact_close);
    end else if (CHECK > 2) begin
      if (rst_n && (steps != 2'd0 || step_first)) assume (candidates_exact_close);
    end
    if (CHECK == 3) begin
      if (rst_n && (steps != 2'd0 || step_first)) assert (start_matches);
      if (rst_n && steps != 2'd0) assert (metric_matches);
      if (rst_n && steps != 2'd0) assert (spread_first);
      if (rst_n && steps == 2'd2) assert (spread_settled);
    end
  end
`else
  a_best_dominates :
  assert property (@(posedge clk) disable iff (!rst_n)
    steps != 2'd0 || step_first |-> best_dominates);
  a_best_chosen :
  assert property (@(posedge clk) disable iff (!rst_n) steps != 2'd0 || step_first |-> best_chosen);
  a_next_first :
  assert property (@(posedge clk) disable iff (!rst_n) step_first |-> next_first);
  a_next_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    steps != 2'd0 && !step_first |-> next_settled);
  a_candidates_cross :
  assert property (@(posedge clk) disable iff (!rst_n) step_first |-> candidates_cross);
  a_rivals_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    steps != 2'd0 && !step_first |-> rivals_close);
  m_inputs_in_range :
  assume property (@(posedge clk) disable iff (!rst_n) inputs_in_range);
  m_init_settled :
  assume property (@(posedge clk) disable iff (!rst_n) step_first |-> init_settled);
  a_start_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    steps != 2'd0 || step_first |-> start_matches);
  a_branch_matches :
  assert property (@(posedge clk) disable iff (!rst_n) branch_matches);
  a_candidates_exact_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    steps != 2'd0 || step_first |-> candidates_exact_close);
  a_metric_matches :
  assert property (@(posedge clk) disable iff (!rst_n) steps != 2'd0 |-> metric_matches);
  a_spread_first :
  assert property (@(posedge clk) disable iff (!rst_n) steps != 2'd0 |-> spread_first);
  a_spread_settled :
  assert property (@(posedge clk) disable iff (!rst_n) steps == 2'd2 |-> spread_settled);
`endif

endmodule
