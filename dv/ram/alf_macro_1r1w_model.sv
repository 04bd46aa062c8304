// One-read one-write register-file macro model

module alf_macro_1r1w_model #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  localparam int NOISE_WORDS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] mem[DEPTH];
  logic collision;

  function automatic logic [WIDTH-1:0] noise();
    // verilator lint_off UNUSEDSIGNAL
    logic [NOISE_WORDS-1:0][31:0] words;
    // verilator lint_on UNUSEDSIGNAL
    for (int i = 0; i < NOISE_WORDS; i++) words[i] = $urandom();
    return WIDTH'(words);
  endfunction

  // Write port
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= wdata_in;
  end

  // The Liberty file gives no result for a read of the word being written, so that read returns
  // random bits, as does every cycle that does not follow a read.
  assign collision = wen_in && (waddr_in == raddr_in);

  always_ff @(posedge rclk) begin
    if (ren_in && !collision) rdata_out <= mem[raddr_in];
    else rdata_out <= noise();
  end

`ifndef SYNTHESIS
  // Only whole-word writes are modelled
  a_full_mask :
  assert property (@(posedge wclk) wen_in |-> (wmask_in == '1))
  else $error("%m: write with a partial mask");
`endif

endmodule
