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
    input  logic                                    code_duo,
    input  logic        [NUM_STATES-1:0][ SM_W-1:0] alpha,
    input  logic        [NUM_STATES-1:0][ SM_W-1:0] beta,
    input  logic        [ NUM_PATHS-1:0][ BM_W-1:0] path_metric,
    input  logic        [    SIDE_W-1:0]            side_in,
    output logic                                    out_valid,
    output logic signed [     SYM_N-1:0][LLR_W-1:0] llr,
    output logic        [    SIDE_W-1:0]            side_out
);

  localparam int LATENCY = 4;
  localparam int TREE_STAGE = 2;
  localparam int TREE_SPAN = SYMBOL_PATHS / TREE_STAGE;

  logic [LATENCY-1:0] valid_pipe;
  logic [LATENCY-2:0] duo_pipe;
  logic [LATENCY-1:0][SIDE_W-1:0] side_pipe;

  logic [NUM_STATES-1:0][PATH_W-1:0] alpha_rel;
  logic [NUM_STATES-1:0][PATH_W-1:0] beta_rel;
  logic [NUM_PATHS-1:0][PATH_W-1:0] path_sum;
  logic [NUM_SYMBOLS-1:0][SYMBOL_PATHS-1:0][PATH_W-1:0] symbol_sum;
  logic [NUM_SYMBOLS-1:0][TREE_STAGE-1:0][PATH_W-1:0] partial_best;
  logic [NUM_SYMBOLS-1:0][PATH_W-1:0] symbol_best;
  logic [NUM_SYMBOLS-1:0][PATH_W-1:0] operand;

  // Take both vectors relative to state 0
  always_comb begin
    for (int state = 0; state < NUM_STATES; state++) begin
      alpha_rel[state] = widen(alpha[state] - alpha[0]);
      beta_rel[state]  = widen(beta[state] - beta[0]);
    end
  end

  // Add the path metric to its origin and end
  for (genvar path = 0; path < NUM_PATHS; path++) begin : g_path
    localparam int Origin = path_origin(path);
    localparam int End = path_end(path);
    assign path_sum[path] = alpha_rel[Origin] + beta_rel[End] + extend(path_metric[path]);
  end

  // Group the sums by symbol in the mode's order
  for (genvar symbol = 0; symbol < NUM_SYMBOLS; symbol++) begin : g_symbol
    for (genvar rank = 0; rank < SYMBOL_PATHS; rank++) begin : g_rank
      localparam int BinaryPath = symbol_path(symbol, rank, 1'b0);
      localparam int DuoPath = symbol_path(symbol, rank, 1'b1);
      always_ff @(posedge clk) begin
        symbol_sum[symbol][rank] <= code_duo ? path_sum[DuoPath] : path_sum[BinaryPath];
      end
    end
  end

  // Reduce each group of 8 sums to 2
  always_ff @(posedge clk) begin
    for (int symbol = 0; symbol < NUM_SYMBOLS; symbol++) begin
      for (int half = 0; half < TREE_STAGE; half++) begin
        partial_best[symbol][half] <= max4(
            symbol_sum[symbol][TREE_SPAN*half],
            symbol_sum[symbol][TREE_SPAN*half+1],
            symbol_sum[symbol][TREE_SPAN*half+2],
            symbol_sum[symbol][TREE_SPAN*half+3]
        );
      end
    end
  end

  // Finish the symbol maxima. Binary mode then takes the maximum of each bit value, u0 = 0 and 1
  // first and u1 = 0 and 1 next.
  always_comb begin
    for (int symbol = 0; symbol < NUM_SYMBOLS; symbol++) begin
      symbol_best[symbol] = max2(partial_best[symbol][0], partial_best[symbol][1]);
    end
  end

  always_ff @(posedge clk) begin
    if (duo_pipe[1]) begin
      operand <= symbol_best;
    end else begin
      operand[0] <= max2(symbol_best[0], symbol_best[1]);
      operand[1] <= max2(symbol_best[2], symbol_best[3]);
      operand[2] <= max2(symbol_best[0], symbol_best[2]);
      operand[3] <= max2(symbol_best[1], symbol_best[3]);
    end
  end

  // Subtract the maximum of bit value one, or of symbol 00
  always_ff @(posedge clk) begin
    if (duo_pipe[2]) begin
      for (int symbol = 1; symbol < NUM_SYMBOLS; symbol++) begin
        llr[symbol-1] <= LLR_W'($signed(operand[symbol])) - LLR_W'($signed(operand[0]));
      end
    end else begin
      llr[0] <= LLR_W'($signed(operand[0])) - LLR_W'($signed(operand[1]));
      llr[1] <= LLR_W'($signed(operand[2])) - LLR_W'($signed(operand[3]));
      llr[2] <= '0;
    end
  end

  // Carry valid, mode and side data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    duo_pipe  <= {duo_pipe[LATENCY-3:0], code_duo};
    side_pipe <= {side_pipe[LATENCY-2:0], side_in};
  end

  assign out_valid = valid_pipe[LATENCY-1];
  assign side_out  = side_pipe[LATENCY-1];

  function automatic logic [PATH_W-1:0] widen(logic signed [SM_W-1:0] value);
    return PATH_W'(value);
  endfunction

  function automatic logic [PATH_W-1:0] extend(logic signed [BM_W-1:0] value);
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
  function automatic logic relative_fits(logic [PATH_W-1:0] value, int limit);
    return int'($signed(value)) <= limit && int'($signed(value)) >= -limit;
  endfunction

  // Check that the relative metrics stay inside the path width
  logic relative_bound;
  always_comb begin
    relative_bound = 1'b1;
    for (int state = 0; state < NUM_STATES; state++) begin
      if (!relative_fits(
              alpha_rel[state], SPREAD_FIRST[code_duo]
          ) || !relative_fits(
              beta_rel[state], SPREAD_FIRST[code_duo]
          )) begin
        relative_bound = 1'b0;
      end
    end
  end

  a_relative_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> relative_bound);
`endif

endmodule
