// HARQ job flag copy

// Keep every instance as its own netlist. Flattened, the copies are equal flops of one module and
// synthesis merges them back into a single register with the full fanout.
(* keep_hierarchy *)
module alf_harq_flag_copy (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  logic in_flag,
    output logic out_valid,
    input  logic out_ready,
    output logic out_flag
);

  // Register the flag in step with the group slice
  alf_axi_slice #(
      .T(logic)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_flag),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_flag)
  );

endmodule
