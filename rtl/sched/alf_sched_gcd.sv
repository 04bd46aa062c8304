// Sequential coprime test

module alf_sched_gcd #(
    parameter int WIDTH = 16
) (
    input  logic             clk,
    // Assertions use rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic             start,
    input  logic [WIDTH-1:0] a_in,
    input  logic [WIDTH-1:0] b_in,
    output logic             result_valid,
    output logic             coprime
);

  localparam int MAX_STEPS = 2 * WIDTH + 1;

  typedef enum logic [1:0] {
    GCD_IDLE,
    GCD_RUN,
    GCD_DONE
  } gcd_state_e;

  gcd_state_e state;
  logic [WIDTH-1:0] odd_value;
  logic [WIDTH-1:0] other_value;
  logic [WIDTH-1:0] difference;
  logic odd_larger;
  logic [$clog2(MAX_STEPS+1)-1:0] steps;

  // Subtract the smaller odd value
  always_comb begin
    odd_larger = odd_value > other_value;
    difference = odd_larger ? (odd_value - other_value) : (other_value - odd_value);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= GCD_IDLE;
      odd_value <= '0;
      other_value <= '0;
      coprime <= 1'b0;
      steps <= '0;
    end else begin
      steps <= (state == GCD_RUN) ? steps + 1'b1 : '0;
      if (start) begin
        // Settle the cases the loop does not cover
        if ((a_in == '0) || (b_in == '0)) begin
          coprime <= ((a_in | b_in) == WIDTH'(1));
          state   <= GCD_DONE;
        end else if (!a_in[0] && !b_in[0]) begin
          coprime <= 1'b0;
          state   <= GCD_DONE;
        end else begin
          odd_value <= a_in[0] ? a_in : b_in;
          other_value <= a_in[0] ? b_in : a_in;
          state <= GCD_RUN;
        end
      end else if (state == GCD_RUN) begin
        // Halve an even value or subtract and halve
        if (other_value == '0) begin
          coprime <= (odd_value == WIDTH'(1));
          state   <= GCD_DONE;
        end else if (!other_value[0]) begin
          other_value <= other_value >> 1;
        end else begin
          if (odd_larger) odd_value <= other_value;
          other_value <= difference >> 1;
        end
      end
    end
  end

  assign result_valid = (state == GCD_DONE);

`ifndef SYNTHESIS
  a_odd_invariant :
  assert property (@(posedge clk) disable iff (!rst_n) (state == GCD_RUN) |-> odd_value[0]);
  a_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(steps) <= MAX_STEPS);
`endif

endmodule
