// Engine output stage stand-in for engine timing

module alf_engine_out
  import alf_pkg::*;
  import alf_engine_pkg::*;
#(
    parameter int REC_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Finished blocks from the controller
    input  logic     rec_valid,
    input  eng_rec_t rec_in,
    output logic     rec_space,

    // Reader of the hard-decision store
    output logic           out_init,
    output logic           out_buf,
    output logic [K_W-1:0] out_quads,
    output logic           out_adv,
    input  logic           out_grant,
    input  logic           out_data_valid,
    input  logic [   63:0] out_data,

    // Buffer handed back once read
    output logic hd_release,
    output logic hd_release_buf,

    // Packer side
    output logic         res_valid,
    input  logic         res_ready,
    output alf_dec_res_t res,
    output logic         hd_valid,
    input  logic         hd_ready,
    output alf_hd_beat_t hd
);

  localparam int IN_W = $bits(
      {rec_valid, rec_in, out_grant, out_data_valid, out_data, res_ready, hd_ready}
  );
  localparam int OUT_W = $bits(
      {
        rec_space,
        out_init,
        out_buf,
        out_quads,
        out_adv,
        hd_release,
        hd_release_buf,
        res_valid,
        res,
        hd_valid,
        hd
      }
  );

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk     (clk),
      .in_bits ({rec_valid, rec_in, out_grant, out_data_valid, out_data, res_ready, hd_ready}),
      .out_bits(out_q)
  );

  assign {
    rec_space,
    out_init,
    out_buf,
    out_quads,
    out_adv,
    hd_release,
    hd_release_buf,
    res_valid,
    res,
    hd_valid,
    hd
  } = out_q;

endmodule
