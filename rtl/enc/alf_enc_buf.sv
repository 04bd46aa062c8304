// Encoder input buffer, natural and interleaved copies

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

  // Natural copy, one beat per word
  alf_ram_1r1w #(
      .WIDTH(BIT_BEAT_W),
      .DEPTH(WORDS)
  ) u_natural (
      .clk  (clk),
      .re   (nat_re),
      .raddr(nat_raddr),
      .rdata(nat_rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  // Interleaved copy, bank b holding bits b and b + 32 of every beat
  for (genvar b = 0; b < ENC_BANKS; b++) begin : g_bank
    alf_ram_1r1w #(
        .WIDTH(2),
        .DEPTH(WORDS)
    ) u_bank (
        .clk  (clk),
        .re   (ilv_re),
        .raddr(ilv_raddr[b]),
        .rdata(ilv_rdata[b]),
        .we   (we),
        .waddr(waddr),
        .wdata({wdata[ENC_BANKS+b], wdata[b]})
    );
  end

`ifndef SYNTHESIS
  a_no_read_while_written :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> !nat_re && !ilv_re);
`endif

endmodule
