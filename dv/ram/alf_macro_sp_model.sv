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

  localparam int NOISE_WORDS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] mem[DEPTH];

  function automatic logic [WIDTH-1:0] noise();
    // verilator lint_off UNUSEDSIGNAL
    logic [NOISE_WORDS-1:0][31:0] words;
    // verilator lint_on UNUSEDSIGNAL
    for (int i = 0; i < NOISE_WORDS; i++) words[i] = $urandom();
    return WIDTH'(words);
  endfunction

  // Write port
  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
  end

  // Read data is only defined in the cycle after a read. Every other cycle, including the one
  // after a write, shows fresh random bits in place of the unknown value.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else rd_out <= noise();
  end

endmodule
