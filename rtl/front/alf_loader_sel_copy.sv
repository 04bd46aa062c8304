// Loader buffer select copy

// Keep every instance as its own netlist, so that synthesis cannot merge the copy with the
// loader's own select, which toggles in the same cycles.
(* keep_hierarchy *)
module alf_loader_sel_copy (
    input  logic clk,
    input  logic rst_n,
    input  logic toggle,
    output logic sel
);

  // Follow the buffer ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sel <= 1'b0;
    else if (toggle) sel <= !sel;
  end

`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !toggle |=> $stable(sel));
`endif

endmodule
