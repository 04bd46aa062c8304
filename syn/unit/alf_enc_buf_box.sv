// Input buffer stand-in for encoder timing

module alf_enc_buf
  import alf_pkg::*;
  import alf_enc_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int WORDS = CFG.k_max / BIT_BEAT_W,
    localparam int WORD_W = $clog2(WORDS)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              we,
    input  logic [    WORD_W-1:0]             waddr,
    input  logic [BIT_BEAT_W-1:0]             wdata,
    input  logic                              nat_re,
    input  logic [    WORD_W-1:0]             nat_raddr,
    output logic [BIT_BEAT_W-1:0]             nat_rdata,
    input  logic                              ilv_re,
    input  logic [ ENC_BANKS-1:0][WORD_W-1:0] ilv_raddr,
    output logic [ ENC_BANKS-1:0][       1:0] ilv_rdata
);

  localparam int IN_W = $bits({we, waddr, wdata, nat_re, nat_raddr, ilv_re, ilv_raddr});
  localparam int OUT_W = $bits({nat_rdata, ilv_rdata});

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk     (clk),
      .in_bits ({we, waddr, wdata, nat_re, nat_raddr, ilv_re, ilv_raddr}),
      .out_bits(out_q)
  );

  assign {nat_rdata, ilv_rdata} = out_q;

endmodule
