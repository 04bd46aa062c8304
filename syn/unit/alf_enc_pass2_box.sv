// Second encoding pass stand-in for encoder timing

module alf_enc_pass2
  import alf_pkg::*;
  import alf_enc_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int WORDS = CFG.k_max / BIT_BEAT_W,
    localparam int WORD_W = $clog2(WORDS)
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               start_valid,
    output logic                                               start_ready,
    input  logic          [    BUF_W-1:0]                      start_buf,
    input  alf_enc_ctx_t                                       start_ctx,
    input  logic          [TRELLIS_W-1:0]                      start_z1,
    input  logic          [TRELLIS_W-1:0]                      start_z2,
    input  alf_enc_ilv_t  [ NUM_BUFS-1:0]                      tables,
    input  logic          [ NUM_BUFS-1:0][   CHUNK_W-1:0]      chunks,
    output logic                                               nat_read_valid,
    output logic          [   WORD_W-1:0]                      nat_read_addr,
    input  logic          [ NUM_BUFS-1:0][BIT_BEAT_W-1:0]      nat_read_data,
    output logic                                               ilv_read_valid,
    output logic          [    BUF_W-1:0]                      read_buf,
    output logic          [ENC_BANKS-1:0][    WORD_W-1:0]      ilv_read_addr,
    input  logic          [ NUM_BUFS-1:0][ ENC_BANKS-1:0][1:0] ilv_read_data,
    output logic                                               release_valid,
    output logic          [    BUF_W-1:0]                      release_buf,
    output logic                                               beat_valid,
    input  logic                                               beat_ready,
    output alf_enc_beat_t                                      beat
);

  localparam int IN_W = $bits(
      {
        start_valid,
        start_buf,
        start_ctx,
        start_z1,
        start_z2,
        tables,
        chunks,
        nat_read_data,
        ilv_read_data,
        beat_ready
      }
  );
  localparam int OUT_W = $bits(
      {
        start_ready,
        nat_read_valid,
        nat_read_addr,
        ilv_read_valid,
        read_buf,
        ilv_read_addr,
        release_valid,
        release_buf,
        beat_valid,
        beat
      }
  );

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk(clk),
      .in_bits({
        start_valid,
        start_buf,
        start_ctx,
        start_z1,
        start_z2,
        tables,
        chunks,
        nat_read_data,
        ilv_read_data,
        beat_ready
      }),
      .out_bits(out_q)
  );

  assign {
    start_ready,
    nat_read_valid,
    nat_read_addr,
    ilv_read_valid,
    read_buf,
    ilv_read_addr,
    release_valid,
    release_buf,
    beat_valid,
    beat
  } = out_q;

endmodule
