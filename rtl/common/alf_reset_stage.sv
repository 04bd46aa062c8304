// Unit reset release stage

// Keep every instance as its own netlist. Flattened, the stages are equal flip-flops and synthesis
// merges them back into one flop that drives every unit.
(* keep_hierarchy *)
module alf_reset_stage (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic released;

  // Clear at once, set on the next clock edge
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) released <= 1'b0;
    else released <= 1'b1;
  end

`ifdef SYNTHESIS
  assign rst_n_out = released;
`else
  // Hold the output low while the input is low, as the level-sensitive clear of the silicon does.
  // From a random initial state the input can start low, and the flop then sees no falling edge.
  assign rst_n_out = released && rst_n_in;
`endif

`ifndef SYNTHESIS
  a_release_one_edge :
  assert property (@(posedge clk) $rose(rst_n_in) |=> rst_n_out || !rst_n_in);
  a_low_in_reset :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out);
`endif

endmodule
