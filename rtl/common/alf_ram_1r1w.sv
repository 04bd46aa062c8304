// One-read one-write RAM wrapper

module alf_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    // Only the macro mapping reads FORCE_MACRO
    // verilator lint_off UNUSEDPARAM
    parameter bit FORCE_MACRO = 1'b0,
    // verilator lint_on UNUSEDPARAM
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

`ifdef ALF_RAM_MACROS
  localparam int MACRO_THRESHOLD = 4096;
  localparam bit USE_MACRO = FORCE_MACRO || (WIDTH * DEPTH > MACRO_THRESHOLD);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    // Write and read ports; a read of the address written in the same cycle returns the old data
    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
      if (re) rdata <= mem[raddr];
    end
  end
`ifdef ALF_RAM_MACROS
  else begin : g_macro
    // Tile the ASAP7 register-file macros across the width, and in banks of 128 words across the
    // depth. The macro's read data is only defined in the cycle after a read, and a read of the
    // word being written in the same cycle is undefined, so the users never issue one.
    localparam int MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int NUM_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int NUM_BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

    logic [NUM_TILES*MACRO_WIDTH-1:0] tile_wdata;
    // Tile bits past the width are left open
    // verilator lint_off UNUSEDSIGNAL
    logic [NUM_BANKS-1:0][NUM_TILES*MACRO_WIDTH-1:0] tile_rdata;
    // verilator lint_on UNUSEDSIGNAL
    logic [NUM_TILES*MACRO_WIDTH-1:0] tile_wmask;
    logic [MACRO_ADDR_W-1:0] tile_raddr;
    logic [MACRO_ADDR_W-1:0] tile_waddr;
    logic [NUM_BANKS-1:0] bank_re;
    logic [NUM_BANKS-1:0] bank_we;
    logic [BANK_W-1:0] read_bank;

    assign tile_wdata = (NUM_TILES * MACRO_WIDTH)'(wdata);
    assign tile_wmask = '1;
    assign tile_raddr = MACRO_ADDR_W'(raddr);
    assign tile_waddr = MACRO_ADDR_W'(waddr);

    // Select the bank by the upper address bits
    if (NUM_BANKS > 1) begin : g_banks
      logic [BANK_W-1:0] raddr_bank;
      logic [BANK_W-1:0] waddr_bank;

      assign raddr_bank = raddr[ADDR_W-1:MACRO_ADDR_W];
      assign waddr_bank = waddr[ADDR_W-1:MACRO_ADDR_W];

      for (genvar b = 0; b < NUM_BANKS; b++) begin : g_enable
        assign bank_re[b] = re && (raddr_bank == BANK_W'(b));
        assign bank_we[b] = we && (waddr_bank == BANK_W'(b));
      end

      always_ff @(posedge clk) begin
        if (re) read_bank <= raddr_bank;
      end
    end else begin : g_one_bank
      assign bank_re   = re;
      assign bank_we   = we;
      assign read_bank = '0;
    end

    assign rdata = tile_rdata[read_bank][WIDTH-1:0];

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (bank_re[b]),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata[b][t*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_we[b]),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata[t*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (tile_wmask[t*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (bank_re[b]),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata[b][t*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_we[b]),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata[t*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (tile_wmask[t*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (bank_re[b]),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata[b][t*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_we[b]),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata[t*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (tile_wmask[t*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end
`endif

`ifndef SYNTHESIS
  a_raddr_range :
  assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH))
  else $error("alf_ram_1r1w: read address %0d beyond depth %0d", raddr, DEPTH);
  a_waddr_range :
  assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH))
  else $error("alf_ram_1r1w: write address %0d beyond depth %0d", waddr, DEPTH);
`endif

endmodule
