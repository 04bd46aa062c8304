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

  localparam int NOISE_WORDS = (WIDTH + 63) / 64;
  localparam logic [63:0] NOISE_STEP = 64'h9E37_79B9_7F4A_7C15;

  logic [WIDTH-1:0] mem[DEPTH];
  logic collision;

  // Write port
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= wdata_in;
  end

  // The Liberty file gives no result for a read of the word being written, so that read returns
  // unknown bits in four-state runs and random bits otherwise, as does every cycle that does not
  // follow a read.
  assign collision = wen_in && (waddr_in == raddr_in);

`ifdef ALF_RAM_UNKNOWN
  always_ff @(posedge rclk) begin
    if (ren_in && !collision) rdata_out <= mem[raddr_in];
    else rdata_out <= 'x;
  end
`else
  logic [63:0] noise_state;

  // Draw the noise from a generator of its own, seeded once from the initial-state seed. A
  // draw from $urandom in every cycle would shift the testbench's own random sequence by the
  // number of cycles without a read, so the stimulus would change with the initial state.
  initial noise_state = {$urandom(), $urandom()};

  function automatic logic [63:0] mix(input logic [63:0] value);
    logic [63:0] z;
    z = value;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [WIDTH-1:0] noise(input logic [63:0] state);
    // verilator lint_off UNUSEDSIGNAL
    logic [NOISE_WORDS-1:0][63:0] words;
    // verilator lint_on UNUSEDSIGNAL
    for (int i = 0; i < NOISE_WORDS; i++) words[i] = mix(state + 64'(i + 1) * NOISE_STEP);
    return WIDTH'(words);
  endfunction

  always_ff @(posedge rclk) begin
    if (ren_in && !collision) rdata_out <= mem[raddr_in];
    else rdata_out <= noise(noise_state);
  end

  always @(posedge rclk) noise_state <= noise_state + 64'(NOISE_WORDS + 1) * NOISE_STEP;
`endif

`ifndef SYNTHESIS
  // Only whole-word writes are modelled
  a_full_mask :
  assert property (@(posedge wclk) wen_in |-> (wmask_in == '1))
  else $error("%m: write with a partial mask");
`endif

endmodule
