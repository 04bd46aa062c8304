// Repetition combiner stand-in for rate recovery timing

module alf_rr_rep
  import alf_front_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         run,
    input  logic         in_valid,
    input  alf_rr_raw_t  in_item,
    output logic         out_valid,
    output alf_rr_item_t out_item
);

  localparam int IN_W = $bits({run, in_valid, in_item});
  localparam int OUT_W = $bits({out_valid, out_item});

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk     (clk),
      .in_bits ({run, in_valid, in_item}),
      .out_bits(out_q)
  );

  assign {out_valid, out_item} = out_q;

endmodule
