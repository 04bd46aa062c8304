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
  localparam int FOLD_W = IN_W > OUT_W ? IN_W : OUT_W;

  logic [ IN_W-1:0] in_q;
  logic [OUT_W-1:0] out_q;
  logic [OUT_W-1:0] folded;

  // Register every input
  always_ff @(posedge clk) begin
    in_q <= {rec_valid, rec_in, out_grant, out_data_valid, out_data, res_ready, hd_ready};
  end

  // Fold the registered inputs onto the output width. Each output also takes its neighbour, so that
  // no output register is constant or a copy of another and the logic behind it is kept.
  always_comb begin
    for (int o = 0; o < OUT_W; o++) folded[o] = out_q[(o+1)%OUT_W];
    for (int i = 0; i < FOLD_W; i++) folded[i%OUT_W] ^= in_q[i%IN_W];
  end

  // Drive every output from a register
  always_ff @(posedge clk) begin
    out_q <= folded;
  end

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
