// One-read one-write RAM wrapper

module alf_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write and read ports; a read of the address written in the same cycle returns the old data
  always_ff @(posedge clk) begin
    if (we) mem[waddr] <= wdata;
    if (re) rdata <= mem[raddr];
  end

`ifndef SYNTHESIS
  a_raddr_range :
  assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH))
  else $error("alf_ram_1r1w: read address %0d beyond depth %0d", raddr, DEPTH);
  a_waddr_range :
  assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH))
  else $error("alf_ram_1r1w: write address %0d beyond depth %0d", waddr, DEPTH);
`endif

endmodule
