// Single-port RAM wrapper

module alf_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    // Only the macro mapping reads FORCE_MACRO
    // verilator lint_off UNUSEDPARAM
    parameter bit FORCE_MACRO = 1'b0,
    // verilator lint_on UNUSEDPARAM
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef ALF_RAM_MACROS
  localparam int MACRO_THRESHOLD = 4096;
  localparam bit USE_MACRO = FORCE_MACRO || (WIDTH * DEPTH > MACRO_THRESHOLD);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    // Read-first, one cycle read latency
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end
  end
`ifdef ALF_RAM_MACROS
  else begin : g_macro
    // Pick the shallowest ASAP7 macro that holds the depth and tile it across the width. The
    // macro's read data is only defined in the cycle after a read, where the array holds it.
    localparam int MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : (DEPTH <= 256) ? 256 : 2048;
    localparam int MACRO_WIDTH = (DEPTH <= 64) ? 256 : (DEPTH <= 128) ? 64 : (DEPTH <= 256) ? 32 : 39;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int NUM_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

    logic [NUM_TILES*MACRO_WIDTH-1:0] tile_wdata;
    // Tile bits past the width are left open
    // verilator lint_off UNUSEDSIGNAL
    logic [NUM_TILES*MACRO_WIDTH-1:0] tile_rdata;
    // verilator lint_on UNUSEDSIGNAL
    logic [MACRO_ADDR_W-1:0] tile_addr;

    if (DEPTH > 2048) begin : g_too_deep
      $fatal(1, "alf_ram_sp: no macro for depth %0d", DEPTH);
    end

    assign tile_wdata = (NUM_TILES * MACRO_WIDTH)'(wdata);
    assign tile_addr = MACRO_ADDR_W'(addr);
    assign rdata = tile_rdata[WIDTH-1:0];

    for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
      if (MACRO_DEPTH == 64) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata[t*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[t*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO_DEPTH == 128) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata[t*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[t*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO_DEPTH == 256) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata[t*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[t*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata[t*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[t*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end
`endif

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) en |-> (32'(addr) < DEPTH))
  else $error("alf_ram_sp: address %0d beyond depth %0d", addr, DEPTH);
`endif

endmodule
