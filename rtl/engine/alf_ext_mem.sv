// Extrinsic class memories and a-priori reuse memory

module alf_ext_mem
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int NUM_LANES = int'(CFG.num_lanes),
    localparam int DEPTH = int'(CFG.k_max / (4 * CFG.num_lanes)),
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int WIN_W = $clog2(NUM_LANES + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIN_W-1:0] windows,

    // First-half reads at the address stage
    input logic                   rd_en,
    input logic [3:0][       1:0] rd_cls,
    input logic [3:0][ADDR_W-1:0] rd_row,
    input logic [3:0][ WIN_W-1:0] rd_rot,

    // Reuse memory, lane stage for writes and the read stage for second-half reads
    input logic              reuse_we,
    input logic [ADDR_W-1:0] reuse_wr_row,
    input logic              reuse_re,
    input logic [ADDR_W-1:0] reuse_rd_row,
    input logic              lane_mask,
    input logic              lane_second,

    // A-priori values at the lane stage, ports 0 and 1 forward, 2 and 3 backward
    output logic [3:0][NUM_LANES-1:0][EXT_ELEM_W-1:0] apr_data,

    // Write-back at the extrinsic stage
    input logic                                      wr_en,
    input logic [3:0][          1:0]                 wr_cls,
    input logic [3:0][   ADDR_W-1:0]                 wr_row,
    input logic [3:0][    WIN_W-1:0]                 wr_rot,
    input logic [3:0][NUM_LANES-1:0][EXT_ELEM_W-1:0] wr_data,

    // Accesses per class RAM, for checks
    output logic [3:0] cls_rd,
    output logic [3:0] cls_wr
);

  localparam int ROW_BITS = NUM_LANES * EXT_ELEM_W;
  localparam int NUM_CLASSES = 4;

  typedef logic [3:0][NUM_LANES-1:0][EXT_ELEM_W-1:0] quad_row_t;

  logic [NUM_CLASSES-1:0] ram_en;
  logic [NUM_CLASSES-1:0][ADDR_W-1:0] ram_addr;
  logic [NUM_CLASSES-1:0][NUM_LANES-1:0][EXT_ELEM_W-1:0] ram_rdata;
  logic [NUM_CLASSES-1:0][NUM_LANES-1:0][EXT_ELEM_W-1:0] ram_wdata;
  logic [NUM_CLASSES-1:0][ADDR_W-1:0] rd_addr_cls;
  logic [NUM_CLASSES-1:0][ADDR_W-1:0] wr_addr_cls;

  logic rd_en_q;
  logic [3:0][1:0] rd_cls_q;
  logic [3:0][WIN_W-1:0] rd_rot_q;
  logic [3:0][ADDR_W-1:0] wr_row_q;
  logic [3:0][1:0] wr_cls_q;

  quad_row_t net_rd_out;
  logic net_rd_valid;
  logic [3:0] net_rd_we;
  quad_row_t net_wr_out;
  logic net_wr_valid;
  logic [3:0] net_wr_we;

  quad_row_t fresh_row;
  quad_row_t reuse_rdata;
  logic [4*ROW_BITS-1:0] reuse_rdata_flat;

  // Map ports to classes for reads and writes
  always_comb begin
    cls_rd = '0;
    rd_addr_cls = '0;
    cls_wr = '0;
    wr_addr_cls = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int p = NUM_CLASSES - 1; p >= 0; p--) begin
        if (rd_en && rd_cls[p] == 2'(c)) begin
          cls_rd[c] = 1'b1;
          rd_addr_cls[c] = rd_row[p];
        end
        if (net_wr_we[c] && wr_cls_q[p] == 2'(c)) begin
          cls_wr[c] = 1'b1;
          wr_addr_cls[c] = wr_row_q[p];
        end
      end
      ram_en[c]   = cls_rd[c] || cls_wr[c];
      ram_addr[c] = cls_wr[c] ? wr_addr_cls[c] : rd_addr_cls[c];
    end
  end

  assign ram_wdata = net_wr_out;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    alf_ram_sp #(
        .WIDTH(ROW_BITS),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[c]),
        .we   (cls_wr[c]),
        .addr (ram_addr[c]),
        .wdata(ram_wdata[c]),
        .rdata(ram_rdata[c])
    );
  end

  // Hold the read selection for the network
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_en_q <= 1'b0;
    else rd_en_q <= rd_en;
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_cls_q <= rd_cls;
      rd_rot_q <= rd_rot;
    end
    if (wr_en) begin
      wr_row_q <= wr_row;
      wr_cls_q <= wr_cls;
    end
  end

  // Rotate class rows onto the lanes
  alf_bank_net #(
      .NUM_LANES(NUM_LANES),
      .WIDTH(EXT_ELEM_W),
      .WRITE(1'b0)
  ) u_rd_net (
      .clk      (clk),
      .rst_n    (rst_n),
      .windows  (windows),
      .in_valid (rd_en_q),
      .sel_cls  (rd_cls_q),
      .sel_rot  (rd_rot_q),
      .in_data  (ram_rdata),
      .out_valid(net_rd_valid),
      .out_data (net_rd_out),
      .out_we   (net_rd_we)
  );

  // Rotate lane results back onto the class rows
  alf_bank_net #(
      .NUM_LANES(NUM_LANES),
      .WIDTH(EXT_ELEM_W),
      .WRITE(1'b1)
  ) u_wr_net (
      .clk      (clk),
      .rst_n    (rst_n),
      .windows  (windows),
      .in_valid (wr_en),
      .sel_cls  (wr_cls),
      .sel_rot  (wr_rot),
      .in_data  (wr_data),
      .out_valid(net_wr_valid),
      .out_data (net_wr_out),
      .out_we   (net_wr_we)
  );

  // Mask stale extrinsics in a block's first D1
  assign fresh_row = lane_mask ? '0 : net_rd_out;

  // Keep the first-half reads for the second half
  alf_ram_sp #(
      .WIDTH(4 * ROW_BITS),
      .DEPTH(DEPTH)
  ) u_reuse (
      .clk  (clk),
      .en   (reuse_we || reuse_re),
      .we   (reuse_we),
      .addr (reuse_we ? reuse_wr_row : reuse_rd_row),
      .wdata(fresh_row),
      .rdata(reuse_rdata_flat)
  );

  assign reuse_rdata = quad_row_t'(reuse_rdata_flat);

  // Swap the recursions for the replay, as forward step c was backward step c in the first half
  always_comb begin
    if (lane_second) begin
      apr_data[0] = reuse_rdata[2];
      apr_data[1] = reuse_rdata[3];
      apr_data[2] = reuse_rdata[0];
      apr_data[3] = reuse_rdata[1];
    end else begin
      apr_data = fresh_row;
    end
  end

`ifndef SYNTHESIS
  logic [2:0] wr_ports_per_class[NUM_CLASSES];

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      wr_ports_per_class[c] = '0;
      for (int p = 0; p < NUM_CLASSES; p++) begin
        if (wr_en && wr_cls[p] == 2'(c)) wr_ports_per_class[c] += 3'd1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(cls_rd[c] && cls_wr[c]))
    else $error("alf_ext_mem: class %0d read and written in one cycle", c);

    a_one_write_port :
    assert property (@(posedge clk) disable iff (!rst_n) wr_ports_per_class[c] <= 3'd1)
    else $error("alf_ext_mem: class %0d written by two ports", c);
  end

  a_read_net_no_we :
  assert property (@(posedge clk) disable iff (!rst_n) net_rd_we == '0);

  a_reuse_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(reuse_we && reuse_re))
  else $error("alf_ext_mem: reuse memory read and written in one cycle");

  a_net_valid :
  assert property (@(posedge clk) disable iff (!rst_n) net_wr_valid |-> $past(wr_en));

  a_read_net_timing :
  assert property (@(posedge clk) disable iff (!rst_n) reuse_we |-> net_rd_valid)
  else $error("alf_ext_mem: reuse write without a network read");
`endif

endmodule
