// Radix-4 output metrics

module alf_llr_r4
  import alf_pkg::*;
  import alf_lane_pkg::*;
#(
    parameter int SIDE_W = 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    in_valid,
    input  logic        [NUM_STATES-1:0][ SM_W-1:0] alpha,
    input  logic        [NUM_STATES-1:0][ SM_W-1:0] beta,
    input  logic        [           1:0][ BM_W-1:0] sum,
    input  logic signed [           1:0][ LU_W-1:0] lu,
    input  logic signed [           1:0][ CH_W-1:0] lp,
    input  logic        [    SIDE_W-1:0]            side_in,
    output logic                                    out_valid,
    output logic signed [           1:0][LLR_W-1:0] llr,
    output logic        [    SIDE_W-1:0]            side_out
);

  localparam int LATENCY = 5;
  localparam int TREE_STAGE = 4;

  logic [LATENCY-1:0] valid_pipe;
  logic [LATENCY-1:0][SIDE_W-1:0] side_pipe;

  logic [1:0][BM_W-1:0] sum_q;
  logic signed [1:0][LU_W-1:0] lu_q;
  logic signed [1:0][CH_W-1:0] lp_q;
  logic [NUM_STATES-1:0][SM_W-1:0] alpha_rel;
  logic [NUM_STATES-1:0][SM_W-1:0] beta_rel;
  logic [1:0][NUM_STATES-1:0][1:0][BM_W-1:0] step_branch;
  logic [NUM_STATES-1:0][1:0][PATH_W-1:0] head;
  logic [NUM_STATES-1:0][1:0][PATH_W-1:0] tail;
  logic [NUM_STATES-1:0][PATH_W-1:0] best_head;
  logic [NUM_STATES-1:0][PATH_W-1:0] best_tail;
  logic [1:0][1:0][NUM_STATES-1:0][PATH_W-1:0] group_sum;
  logic [1:0][1:0][TREE_STAGE-1:0][PATH_W-1:0] partial_best;
  logic [1:0][1:0][PATH_W-1:0] group_best;

  // Take both vectors relative to state 0
  always_ff @(posedge clk) begin
    for (int state = 0; state < NUM_STATES; state++) begin
      alpha_rel[state] <= alpha[state] - alpha[0];
      beta_rel[state]  <= beta[state] - beta[0];
    end
    sum_q <= sum;
    lu_q  <= lu;
    lp_q  <= lp;
  end

  // Look up the one-step metric of every state and bit value
  always_comb begin
    for (int state = 0; state < NUM_STATES; state++) begin
      for (int u = 0; u < 2; u++) begin
        for (int step = 0; step < 2; step++) begin
          step_branch[step][state][u] =
              step_metric(sum_q[step], lu_q[step], lp_q[step], u, trellis_parity(state, u));
        end
      end
    end
  end

  // Add the first step to every origin and the second step to every end
  always_ff @(posedge clk) begin
    for (int state = 0; state < NUM_STATES; state++) begin
      for (int u = 0; u < 2; u++) begin
        head[state][u] <= widen(alpha_rel[state]) + widen(SM_W'($signed(step_branch[0][state][u])));
        tail[state][u] <= widen(
            beta_rel[trellis_next(state, u)]
        ) + widen(
            SM_W'($signed(step_branch[1][state][u]))
        );
      end
    end
  end

  // Join the two steps at every middle state. The first bit takes the best tail behind each head
  // and the second bit the best head in front of each tail, so every path is still counted.
  always_comb begin
    for (int state = 0; state < NUM_STATES; state++) begin
      best_head[state] = '0;
      best_tail[state] = max2(tail[state][0], tail[state][1]);
    end
    for (int state = 0; state < NUM_STATES; state++) begin
      best_head[trellis_next(state, 0)] = max2(head[state][0], head[state^1][1]);
    end
    for (int value = 0; value < 2; value++) begin
      for (int state = 0; state < NUM_STATES; state++) begin
        group_sum[0][value][state] = head[state][value] + best_tail[trellis_next(state, value)];
        group_sum[1][value][state] = best_head[state] + tail[state][value];
      end
    end
  end

  // Reduce each group of 8 sums to 4
  always_ff @(posedge clk) begin
    for (int bit_index = 0; bit_index < 2; bit_index++) begin
      for (int value = 0; value < 2; value++) begin
        for (int quad = 0; quad < TREE_STAGE; quad++) begin
          partial_best[bit_index][value][quad] <=
              max2(group_sum[bit_index][value][2*quad], group_sum[bit_index][value][2*quad+1]);
        end
      end
    end
  end

  // Reduce 4 to 1
  always_ff @(posedge clk) begin
    for (int bit_index = 0; bit_index < 2; bit_index++) begin
      for (int value = 0; value < 2; value++) begin
        group_best[bit_index][value] <= max4(
            partial_best[bit_index][value][0],
            partial_best[bit_index][value][1],
            partial_best[bit_index][value][2],
            partial_best[bit_index][value][3]
        );
      end
    end
  end

  // Subtract the bit-one maximum
  always_ff @(posedge clk) begin
    for (int bit_index = 0; bit_index < 2; bit_index++) begin
      llr[bit_index] <= LLR_W'($signed(group_best[bit_index][0])) -
          LLR_W'($signed(group_best[bit_index][1]));
    end
  end

  // Carry valid and side data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    side_pipe <= {side_pipe[LATENCY-2:0], side_in};
  end

  assign out_valid = valid_pipe[LATENCY-1];
  assign side_out  = side_pipe[LATENCY-1];

  function automatic logic [PATH_W-1:0] widen(logic signed [SM_W-1:0] value);
    return PATH_W'(value);
  endfunction

  function automatic logic [PATH_W-1:0] max2(logic [PATH_W-1:0] first, logic [PATH_W-1:0] second);
    return ($signed(first) >= $signed(second)) ? first : second;
  endfunction

  function automatic logic [PATH_W-1:0] max4(logic [PATH_W-1:0] first, logic [PATH_W-1:0] second,
                                             logic [PATH_W-1:0] third, logic [PATH_W-1:0] fourth);
    return max2(max2(first, second), max2(third, fourth));
  endfunction

`ifndef SYNTHESIS
  // Check that the relative metrics stay inside the path width
  logic relative_bound;
  always_comb begin
    relative_bound = 1'b1;
    for (int state = 0; state < NUM_STATES; state++) begin
      if (int'($signed(
              alpha_rel[state]
          )) > SPREAD_FIRST || int'($signed(
              alpha_rel[state]
          )) < -SPREAD_FIRST || int'($signed(
              beta_rel[state]
          )) > SPREAD_FIRST || int'($signed(
              beta_rel[state]
          )) < -SPREAD_FIRST) begin
        relative_bound = 1'b0;
      end
    end
  end

  a_relative_bound :
  assert property (@(posedge clk) disable iff (!rst_n) valid_pipe[0] |-> relative_bound);
`endif

endmodule
