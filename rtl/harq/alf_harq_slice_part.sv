// HARQ input slice part

// Keep every instance as its own netlist. Flattened, the parts share equal pointer and count flops,
// which synthesis merges back into one set that drives the selects of every part.
(* keep_hierarchy *)
module alf_harq_slice_part #(
    parameter type T = logic,
    localparam int DEPTH = 2,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  T                 in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output T                 out_data,
    output logic [CNT_W-1:0] count
);

  // Load an entry on the input valid and the part's own room, so the consumer's ready only moves
  // the pointers
  alf_fifo #(
      .T    (T),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

endmodule
