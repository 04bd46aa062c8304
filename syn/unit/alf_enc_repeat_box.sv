// Coded-stream repeater stand-in for encoder timing

module alf_enc_repeat
  import alf_pkg::*;
  import alf_enc_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    output logic                           in_ready,
    input  alf_enc_beat_t                  in_beat,
    output logic                           m_tvalid,
    input  logic                           m_tready,
    output logic          [COD_BEAT_W-1:0] m_tdata,
    output logic                           m_tlast,
    output logic          [           7:0] m_count,
    output logic          [     TAG_W-1:0] m_tag,
    output logic          [ CPL_IDX_W-1:0] m_cpl_idx
);

  localparam int IN_W = $bits({in_valid, in_beat, m_tready});
  localparam int OUT_W = $bits({in_ready, m_tvalid, m_tdata, m_tlast, m_count, m_tag, m_cpl_idx});

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk     (clk),
      .in_bits ({in_valid, in_beat, m_tready}),
      .out_bits(out_q)
  );

  assign {in_ready, m_tvalid, m_tdata, m_tlast, m_count, m_tag, m_cpl_idx} = out_q;

endmodule
