// Channel buffers

module alf_chan_buf
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int NUM_LANES = int'(CFG.num_lanes),
    localparam int ROW_W = $clog2(CFG.k_max / (2 * CFG.num_lanes)),
    localparam int DEPTH = int'(CFG.k_max / (4 * CFG.num_lanes)),
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int DATA_W = NUM_LANES * STEP_W
) (
    input logic clk,
    input logic rst_n,

    // Loader rows
    input logic              ld_we,
    input logic              ld_slot,
    input logic [ ROW_W-1:0] ld_row,
    input logic [   K_W-1:0] ld_quads,
    input logic [DATA_W-1:0] ld_data,

    // Decode reads, one forward and one backward step per cycle
    input  logic              rd_en,
    input  logic              rd_slot,
    input  logic              rd_second,
    input  logic [   K_W-1:0] rd_step,
    input  logic [   K_W-1:0] blk_steps,
    input  logic [   K_W-1:0] blk_quads,
    output logic [DATA_W-1:0] fwd_row,
    output logic [DATA_W-1:0] bwd_row
);

  localparam int NUM_SLOTS = 2;

  logic [NUM_SLOTS-1:0][1:0] ram_en;
  logic [NUM_SLOTS-1:0][1:0] ram_we;
  logic [NUM_SLOTS-1:0][1:0][ADDR_W-1:0] ram_addr;
  logic [NUM_SLOTS-1:0][1:0][DATA_W-1:0] ram_rdata;

  logic ld_upper;
  logic [K_W-1:0] ld_addr;
  logic [K_W-1:0] lower_addr;
  logic [K_W-1:0] upper_addr;
  logic rd_slot_q;
  logic rd_second_q;

  // Split a loader row into the lower or upper half of the window
  assign ld_upper = (K_W'(ld_row) >= ld_quads);
  assign ld_addr = ld_upper ? (K_W'(ld_row) - ld_quads) : K_W'(ld_row);

  // Pick the rows of both halves for forward step c and backward step W-1-c
  assign lower_addr = rd_second ? (blk_steps - K_W'(1) - rd_step) : rd_step;
  assign upper_addr = rd_second ? (rd_step - blk_quads) : (blk_quads - K_W'(1) - rd_step);

  // Drive the four RAMs
  always_comb begin
    for (int b = 0; b < NUM_SLOTS; b++) begin
      for (int h = 0; h < 2; h++) begin
        if (ld_we && ld_slot == 1'(b)) begin
          ram_en[b][h]   = (ld_upper == 1'(h));
          ram_we[b][h]   = 1'b1;
          ram_addr[b][h] = ADDR_W'(ld_addr);
        end else begin
          ram_en[b][h]   = rd_en && rd_slot == 1'(b);
          ram_we[b][h]   = 1'b0;
          ram_addr[b][h] = (h == 0) ? ADDR_W'(lower_addr) : ADDR_W'(upper_addr);
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_SLOTS; b++) begin : g_slot
    for (genvar h = 0; h < 2; h++) begin : g_half
      alf_ram_sp #(
          .WIDTH(DATA_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[b][h]),
          .we   (ram_we[b][h]),
          .addr (ram_addr[b][h]),
          .wdata(ld_data),
          .rdata(ram_rdata[b][h])
      );
    end
  end

  // Route the halves to the two recursions
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_slot_q   <= rd_slot;
      rd_second_q <= rd_second;
    end
  end

  assign fwd_row = rd_second_q ? ram_rdata[rd_slot_q][1] : ram_rdata[rd_slot_q][0];
  assign bwd_row = rd_second_q ? ram_rdata[rd_slot_q][0] : ram_rdata[rd_slot_q][1];

`ifndef SYNTHESIS
  a_no_load_into_decode :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_we && rd_en) |-> (ld_slot != rd_slot))
  else $error("alf_chan_buf: load and decode on the same buffer");

  a_read_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> (lower_addr < blk_quads && upper_addr < blk_quads))
  else $error("alf_chan_buf: read row outside the window half");

  a_load_row :
  assert property (@(posedge clk) disable iff (!rst_n) ld_we |-> (ld_addr < K_W'(DEPTH)))
  else $error("alf_chan_buf: load row %0d beyond depth", ld_row);
`endif

endmodule
