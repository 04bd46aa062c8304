// Metric stack row select copy

// Keep every instance as its own netlist. Flattened, the copies are equal logic of one module and
// synthesis merges them back into a single compare with the full fanout.
(* keep_hierarchy *)
module alf_stack_sel_copy
  import alf_pkg::*;
(
    input  logic [K_W-1:0] blk_quads,
    input  logic [K_W-1:0] wr_row,
    input  logic [K_W-1:0] rd_row,
    output logic           wr_next,
    output logic           rd_top
);

  assign wr_next = (wr_row == blk_quads - K_W'(2));
  assign rd_top  = (rd_row == blk_quads - K_W'(1));

endmodule
