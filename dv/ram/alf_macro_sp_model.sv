// Single-port RAM macro model

module alf_macro_sp_model #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  localparam int NOISE_WORDS = (WIDTH + 63) / 64;
  localparam logic [63:0] NOISE_STEP = 64'h9E37_79B9_7F4A_7C15;

  logic [WIDTH-1:0] mem[DEPTH];

  // Write port
  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
  end

  // Read data is only defined in the cycle after a read. Every other cycle, including the one
  // after a write, shows unknown bits in four-state runs and fresh random bits otherwise.
`ifdef ALF_RAM_UNKNOWN
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else rd_out <= 'x;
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

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else rd_out <= noise(noise_state);
  end

  always @(posedge clk) noise_state <= noise_state + 64'(NOISE_WORDS + 1) * NOISE_STEP;
`endif

endmodule
