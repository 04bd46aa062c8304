// State-metric stack

module alf_metric_stack
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int NUM_LANES = int'(CFG.num_lanes),
    localparam int DEPTH = int'(CFG.k_max / (4 * CFG.num_lanes)),
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int DATA_W = NUM_LANES * NUM_STATES * SM_W,
    localparam int SEL_COPIES = 12,
    localparam int SLICE_W = DATA_W / SEL_COPIES
) (
    input logic           clk,
    input logic           rst_n,
    input logic [K_W-1:0] blk_quads,

    // Push at the metric stage of first-half steps
    input logic              wr_en,
    input logic [   K_W-1:0] wr_row,
    input logic [DATA_W-1:0] wr_data,

    // Pop at the read stage of second-half steps, data one cycle later
    input  logic              rd_en,
    input  logic [   K_W-1:0] rd_row,
    output logic [DATA_W-1:0] rd_data
);

  logic wr_top;
  logic wr_next;
  logic ram_we;
  logic [DATA_W-1:0] ram_rdata;
  logic [DATA_W-1:0] next_reg;
  logic [DATA_W-1:0] bypass_q;
  logic from_ram_q;
  logic [SEL_COPIES-1:0] wr_next_copy;
  logic [SEL_COPIES-1:0] rd_top;

  // Keep the two rows nearest the turn in flops, as they are popped before a RAM write could land
  assign wr_top  = (wr_row == blk_quads - K_W'(1));
  assign wr_next = (wr_row == blk_quads - K_W'(2));
  assign ram_we  = wr_en && !wr_top && !wr_next;

  alf_ram_sp #(
      .WIDTH(DATA_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_we || (rd_en && rd_row < blk_quads - K_W'(2))),
      .we   (ram_we),
      .addr (ram_we ? ADDR_W'(wr_row) : ADDR_W'(rd_row)),
      .wdata(wr_data),
      .rdata(ram_rdata)
  );

  // Compute the row selects once per slice of the two forwarding registers, so that no select
  // net carries a whole register as its load
  for (genvar copy = 0; copy < SEL_COPIES; copy++) begin : g_sel
    alf_stack_sel_copy u_sel (
        .blk_quads(blk_quads),
        .wr_row   (wr_row),
        .rd_row   (rd_row),
        .wr_next  (wr_next_copy[copy]),
        .rd_top   (rd_top[copy])
    );
  end

  always_ff @(posedge clk) begin
    for (int copy = 0; copy < SEL_COPIES; copy++) begin
      if (wr_en && wr_next_copy[copy]) begin
        next_reg[copy*SLICE_W+:SLICE_W] <= wr_data[copy*SLICE_W+:SLICE_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) from_ram_q <= (rd_row < blk_quads - K_W'(2));
  end

  // Forward the top row from the write of the same cycle
  always_ff @(posedge clk) begin
    if (rd_en) begin
      for (int copy = 0; copy < SEL_COPIES; copy++) begin
        if (rd_top[copy]) bypass_q[copy*SLICE_W+:SLICE_W] <= wr_data[copy*SLICE_W+:SLICE_W];
        else bypass_q[copy*SLICE_W+:SLICE_W] <= next_reg[copy*SLICE_W+:SLICE_W];
      end
    end
  end

  assign rd_data = from_ram_q ? ram_rdata : bypass_q;

  if (DATA_W % SEL_COPIES != 0) begin : g_slice_check
    $error("alf_metric_stack: DATA_W must split into SEL_COPIES equal slices");
  end

`ifndef SYNTHESIS
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ram_we && rd_en && rd_row < blk_quads - K_W'(2)))
  else $error("alf_metric_stack: push and pop on the RAM in one cycle");

  a_top_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_en && rd_row == blk_quads - K_W'(1)) |-> (wr_en && wr_top))
  else $error("alf_metric_stack: top row popped without its push");

  a_select_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_next_copy == {SEL_COPIES{wr_next}} && rd_top == {SEL_COPIES{rd_row == blk_quads - K_W'(1)}})
  else $error("alf_metric_stack: row select copies disagree");

  a_rows :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (wr_row < blk_quads))
  else $error("alf_metric_stack: push row %0d beyond the half window", wr_row);
`endif

endmodule
