// AXI master proof harness

module alf_axi_master_formal
  import alf_pkg::*;
#(
    parameter int NUM_RD = 2,
    parameter int NUM_WR = 2,
    parameter logic [NUM_RD-1:0][AXI_ID_W-1:0] RD_IDS = {4'd8, 4'd0},
    parameter logic [NUM_WR-1:0][AXI_ID_W-1:0] WR_IDS = {4'd9, 4'd1},
    parameter bit CHECK_PORTS = 1'b1,
    parameter bit CHECK_ORDER = 1'b1,
    localparam int WR_IDX_W = (NUM_WR > 1) ? $clog2(NUM_WR) : 1,
    localparam int SEQ_W = 6,
    localparam int CLIENT_TAG_W = WR_IDX_W + SEQ_W
) (
    input logic clk,
    input logic rst_n,
    input logic watch_pick,

    input logic         [NUM_RD-1:0] rd_req_valid,
    input alf_mem_req_t              rd_req      [NUM_RD],
    input logic         [NUM_RD-1:0] rd_rsp_ready,
    input logic         [NUM_WR-1:0] wr_req_valid,
    input alf_mem_req_t              wr_req      [NUM_WR],
    input logic         [NUM_WR-1:0] wr_dat_valid,
    input logic         [NUM_WR-1:0] wr_rsp_ready,

    input logic                  m_axi_awready,
    input logic                  m_axi_wready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid
);

  // Narrow client data, which carries only the tag
  typedef struct packed {
    logic [CLIENT_TAG_W-1:0] data;
    logic [0:0]              strb;
    logic                    last;
  } tag_dat_t;

  typedef struct packed {
    logic [CLIENT_TAG_W-1:0] data;
    logic                    last;
    logic                    err;
  } tag_rsp_t;

  logic            [    NUM_RD-1:0] rd_req_ready;
  logic            [    NUM_RD-1:0] rd_rsp_valid;
  tag_rsp_t                         rd_rsp        [NUM_RD];
  logic            [    NUM_WR-1:0] wr_req_ready;
  logic            [    NUM_WR-1:0] wr_dat_ready;
  tag_dat_t                         wr_dat        [NUM_WR];
  logic            [    NUM_WR-1:0] wr_rsp_valid;
  alf_mem_wr_rsp_t                  wr_rsp        [NUM_WR];

  logic            [  AXI_ID_W-1:0] m_axi_awid;
  logic            [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic            [           7:0] m_axi_awlen;
  logic            [           2:0] m_axi_awsize;
  logic            [           1:0] m_axi_awburst;
  logic                             m_axi_awlock;
  logic            [           3:0] m_axi_awcache;
  logic            [           2:0] m_axi_awprot;
  logic            [           3:0] m_axi_awqos;
  logic                             m_axi_awvalid;
  logic            [AXI_DATA_W-1:0] m_axi_wdata;
  logic            [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                             m_axi_wlast;
  logic                             m_axi_wvalid;
  logic                             m_axi_bready;
  logic            [  AXI_ID_W-1:0] m_axi_arid;
  logic            [AXI_ADDR_W-1:0] m_axi_araddr;
  logic            [           7:0] m_axi_arlen;
  logic            [           2:0] m_axi_arsize;
  logic            [           1:0] m_axi_arburst;
  logic                             m_axi_arlock;
  logic            [           3:0] m_axi_arcache;
  logic            [           2:0] m_axi_arprot;
  logic            [           3:0] m_axi_arqos;
  logic                             m_axi_arvalid;
  logic                             m_axi_rready;

  alf_axi_master #(
      .NUM_RD      (NUM_RD),
      .NUM_WR      (NUM_WR),
      .RD_IDS      (RD_IDS),
      .WR_IDS      (WR_IDS),
      .mem_rd_rsp_t(tag_rsp_t),
      .mem_wr_dat_t(tag_dat_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp_ready (rd_rsp_ready),
      .rd_rsp       (rd_rsp),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req       (wr_req),
      .wr_dat_valid (wr_dat_valid),
      .wr_dat_ready (wr_dat_ready),
      .wr_dat       (wr_dat),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp_ready (wr_rsp_ready),
      .wr_rsp       (wr_rsp),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // Start in reset
  logic init_done = 1'b0;

  always_ff @(posedge clk) init_done <= 1'b1;

  always_comb begin
    if (!init_done) assume (!rst_n);
  end

  // Clients hold requests and data until taken, with aligned addresses and 1 to 256 beats
  logic [NUM_RD-1:0] rd_waiting;
  logic [NUM_WR-1:0] wr_waiting;
  logic [NUM_WR-1:0] dat_waiting;
  alf_mem_req_t rd_held[NUM_RD];
  alf_mem_req_t wr_held[NUM_WR];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_waiting  <= '0;
      wr_waiting  <= '0;
      dat_waiting <= '0;
    end else begin
      rd_waiting  <= rd_req_valid & ~rd_req_ready;
      wr_waiting  <= wr_req_valid & ~wr_req_ready;
      dat_waiting <= wr_dat_valid & ~wr_dat_ready;
    end
  end

  always_ff @(posedge clk) begin
    rd_held <= rd_req;
    wr_held <= wr_req;
  end

  always_comb begin
    for (int c = 0; c < NUM_RD; c++) begin
      if (rst_n && rd_req_valid[c]) begin
        assume (rd_req[c].addr[5:0] == '0);
        assume (rd_req[c].beats != '0 && rd_req[c].beats <= 9'd256);
      end
      if (rst_n && rd_waiting[c]) assume (rd_req_valid[c] && rd_req[c] == rd_held[c]);
    end
    for (int c = 0; c < NUM_WR; c++) begin
      if (rst_n && wr_req_valid[c]) begin
        assume (wr_req[c].addr[5:0] == '0);
        assume (wr_req[c].beats != '0 && wr_req[c].beats <= 9'd256);
      end
      if (rst_n && wr_waiting[c]) assume (wr_req_valid[c] && wr_req[c] == wr_held[c]);
      if (rst_n && dat_waiting[c]) assume (wr_dat_valid[c]);
    end
  end

  // Each client numbers its data beats, and the tag holds the client and that number
  logic [NUM_WR-1:0][SEQ_W-1:0] dat_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dat_seq <= '0;
    else begin
      for (int c = 0; c < NUM_WR; c++) begin
        if (wr_dat_valid[c] && wr_dat_ready[c]) dat_seq[c] <= dat_seq[c] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_WR; c++) begin
      wr_dat[c].data = {WR_IDX_W'(c), dat_seq[c]};
      wr_dat[c].strb = 1'b1;
      wr_dat[c].last = 1'b0;
    end
  end

  // Memory answers only bursts in flight, on known IDs
  logic [NUM_RD-1:0][5:0] mem_reads;
  logic [NUM_WR-1:0][5:0] mem_writes;
  logic [NUM_RD-1:0] r_known;
  logic [NUM_WR-1:0] b_known;
  logic [5:0] writes_unanswered;

  // A write response follows the last data beat of its burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writes_unanswered <= '0;
    else
      writes_unanswered <= writes_unanswered + 6'(m_axi_wvalid && m_axi_wready && m_axi_wlast) -
          6'(m_axi_bvalid && m_axi_bready);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_reads  <= '0;
      mem_writes <= '0;
    end else begin
      for (int c = 0; c < NUM_RD; c++) begin
        mem_reads[c] <= mem_reads[c] + 6'(m_axi_arvalid && m_axi_arready && m_axi_arid == RD_IDS[c]) -
            6'(m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == RD_IDS[c]);
      end
      for (int c = 0; c < NUM_WR; c++) begin
        mem_writes[c] <= mem_writes[c] +
            6'(m_axi_awvalid && m_axi_awready && m_axi_awid == WR_IDS[c]) -
            6'(m_axi_bvalid && m_axi_bready && m_axi_bid == WR_IDS[c]);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_RD; c++) r_known[c] = (m_axi_rid == RD_IDS[c]) && (mem_reads[c] != '0);
    for (int c = 0; c < NUM_WR; c++) b_known[c] = (m_axi_bid == WR_IDS[c]) && (mem_writes[c] != '0);
    if (rst_n && m_axi_rvalid) assume (r_known != '0);
    if (rst_n && m_axi_bvalid) assume (b_known != '0 && writes_unanswered != '0);
  end

  alf_axi_master_props #(
      .NUM_RD      (NUM_RD),
      .NUM_WR      (NUM_WR),
      .RD_IDS      (RD_IDS),
      .WR_IDS      (WR_IDS),
      .CLIENT_TAG_W(CLIENT_TAG_W),
      .CHECK_PORTS (CHECK_PORTS),
      .CHECK_ORDER (CHECK_ORDER)
  ) u_props (
      .clk          (clk),
      .rst_n        (rst_n),
      .watch_pick   (watch_pick),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  if (CHECK_PORTS) begin : g_ports
    // Splitters walk a request of 1 to 256 beats
    for (genvar c = 0; c < NUM_RD; c++) begin : g_rd_split
      a_rd_walk :
      assert property (@(posedge clk) disable iff (!rst_n)
        !u_dut.g_rd_split[c].u_splitter.active ||
        (u_dut.g_rd_split[c].u_splitter.remaining != '0 &&
        u_dut.g_rd_split[c].u_splitter.remaining <= 9'd256));
    end

    for (genvar c = 0; c < NUM_WR; c++) begin : g_wr_split
      a_wr_walk :
      assert property (@(posedge clk) disable iff (!rst_n)
        !u_dut.g_wr_split[c].u_splitter.active ||
        (u_dut.g_wr_split[c].u_splitter.remaining != '0 &&
        u_dut.g_wr_split[c].u_splitter.remaining <= 9'd256));
    end

    // Read bursts of a client at the port, in the address register and in the read slice
    logic [NUM_RD-1:0][5:0] reads_held;

    always_comb begin
      for (int c = 0; c < NUM_RD; c++) begin
        reads_held[c] = u_props.g_ports.reads_open[c] + 6'(m_axi_arvalid && m_axi_arid == RD_IDS[c]) +
          6'(u_dut.u_r_slice.out_valid && u_dut.u_r_slice.out_data.last &&
          u_dut.u_r_slice.out_data.id == RD_IDS[c]) +
          6'(u_dut.u_r_slice.skid_valid && u_dut.u_r_slice.skid_data.last &&
          u_dut.u_r_slice.skid_data.id == RD_IDS[c]);
      end
    end

    for (genvar c = 0; c < NUM_RD; c++) begin : g_rd_count
      a_rd_track :
      assert property (@(posedge clk) disable iff (!rst_n)
        reads_held[c] == 6'(u_dut.rd_track_count[c]) && u_dut.rd_track_count[c] <= 5'd16 &&
        mem_reads[c] == u_props.g_ports.reads_open[c]);
    end
  end

  // Write bursts in the order queue and in the write slice against the port counts
  if (CHECK_ORDER) begin : g_order
    localparam int ORDER_DEPTH = 32;
    localparam int ORDER_PTR_W = 5;

    typedef struct packed {
      logic [WR_IDX_W-1:0] client;
      logic [3:0]          len;
      logic                final_burst;
    } order_t;

    typedef struct packed {
      logic                valid;
      logic                last;
      logic [WR_IDX_W-1:0] client;
      logic [SEQ_W-1:0]    seq;
    } beat_t;

    order_t order[ORDER_DEPTH];
    order_t order_tail;
    logic [5:0] order_count;
    beat_t slice_beat[2];
    logic [5:0] slice_lasts;
    logic [1:0] slice_count;
    logic [WR_IDX_W-1:0] watch_client;
    logic watch_in_queue;
    logic [5:0] watch_pos;
    logic [1:0] watch_in_slice;
    logic [1:0] lasts_before;
    logic slice_ok;
    logic [3:0] trailing;
    logic [NUM_WR-1:0] seq_ok;
    logic [WR_IDX_W-1:0] head_client;

    always_comb begin
      for (int i = 0; i < ORDER_DEPTH; i++) begin
        order[i] = order_t'(u_dut.u_w_order.slots[u_dut.u_w_order.rd_ptr+ORDER_PTR_W'(i)]);
      end
      order_tail = order_t'(u_dut.u_w_order.slots[u_dut.u_w_order.wr_ptr-ORDER_PTR_W'(1)]);
      order_count = 6'(u_dut.u_w_order.count);
      head_client = order[0].client;

      slice_beat[0].valid = u_dut.u_w_slice.out_valid;
      slice_beat[0].last = u_dut.u_w_slice.out_data.last;
      slice_beat[0].client = u_dut.u_w_slice.out_data.data[SEQ_W+:WR_IDX_W];
      slice_beat[0].seq = u_dut.u_w_slice.out_data.data[SEQ_W-1:0];
      slice_beat[1].valid = u_dut.u_w_slice.skid_valid;
      slice_beat[1].last = u_dut.u_w_slice.skid_data.last;
      slice_beat[1].client = u_dut.u_w_slice.skid_data.data[SEQ_W+:WR_IDX_W];
      slice_beat[1].seq = u_dut.u_w_slice.skid_data.data[SEQ_W-1:0];
      slice_count = 2'(slice_beat[0].valid) + 2'(slice_beat[1].valid);
      slice_lasts = 6'(slice_beat[0].valid && slice_beat[0].last) +
          6'(slice_beat[1].valid && slice_beat[1].last);

      watch_client = '0;
      for (int c = 0; c < NUM_WR; c++) begin
        if (WR_IDS[c] == u_props.g_order.watch_id) watch_client = WR_IDX_W'(c);
      end

      // Place the followed burst in the queue or in the slice
      watch_in_queue = (u_props.g_order.watch_ahead >= slice_lasts);
      watch_pos = u_props.g_order.watch_ahead - slice_lasts;
      slice_ok = !slice_beat[1].valid || slice_beat[0].valid;
      watch_in_slice = '0;
      lasts_before = '0;
      for (int i = 0; i < 2; i++) begin
        if (slice_beat[i].valid) begin
          if (watch_in_queue ? (watch_pos == '0 && 6'(lasts_before) == slice_lasts) :
              (6'(lasts_before) == u_props.g_order.watch_ahead)) begin
            watch_in_slice = watch_in_slice + 2'd1;
            if (u_props.g_order.watch_armed && slice_beat[i].client != watch_client) begin
              slice_ok = 1'b0;
            end
          end
          if (slice_beat[i].last) lasts_before = lasts_before + 2'd1;
        end
      end

      // Slice beats of the followed burst carry its client, and a partly sent head its own
      trailing = '0;
      lasts_before = '0;
      for (int i = 0; i < 2; i++) begin
        if (slice_beat[i].valid) begin
          if (6'(lasts_before) == slice_lasts) begin
            trailing = trailing + 4'd1;
            if (slice_beat[i].client != head_client) slice_ok = 1'b0;
          end
          if (slice_beat[i].last) lasts_before = lasts_before + 2'd1;
        end
      end

      // Each client's beats in the slice continue its count at the port
      for (int c = 0; c < NUM_WR; c++) begin
        logic [SEQ_W-1:0] seq;
        seq = u_props.g_order.g_tag.next_seq[c];
        seq_ok[c] = 1'b1;
        for (int i = 0; i < 2; i++) begin
          if (slice_beat[i].valid && slice_beat[i].client == WR_IDX_W'(c)) begin
            if (slice_beat[i].seq != seq) seq_ok[c] = 1'b0;
            seq = seq + 1'b1;
          end
        end
        if (seq != dat_seq[c]) seq_ok[c] = 1'b0;
      end
    end

    a_order_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(u_props.g_order.writes_open) + 32'(u_props.g_order.aw_new) ==
        32'(order_count) + 32'(slice_lasts) &&
        order_count <= 6'(ORDER_DEPTH) &&
        u_dut.u_w_order.wr_ptr - u_dut.u_w_order.rd_ptr == ORDER_PTR_W'(order_count));
    a_order_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(u_dut.wr_outstanding) == 32'(order_count) + 32'(slice_lasts) +
        32'(writes_unanswered) + 32'(u_dut.b_valid) && u_dut.wr_outstanding <= 6'd32 &&
        (!u_dut.b_valid || u_dut.wr_retire));
    a_order_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_props.g_order.aw_new || (order_count != '0 && m_axi_awlen[7:4] == '0 &&
        order_tail.len == m_axi_awlen[3:0] && WR_IDS[order_tail.client] == m_axi_awid &&
        (order_count != 6'd1 || u_dut.w_beat == '0)));
    a_order_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        (order_count != '0 || u_dut.w_beat == '0) && u_dut.w_beat <= order[0].len);
    a_order_slice :
    assert property (@(posedge clk) disable iff (!rst_n)
        slice_ok && (&seq_ok) && trailing <= u_dut.w_beat);
    a_order_watch :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_props.g_order.watch_armed || (watch_in_queue ?
        (watch_pos < order_count && order[watch_pos].len == u_props.g_order.watch_len &&
        order[watch_pos].client == watch_client && (watch_pos != '0 ||
        u_dut.w_beat == u_props.g_order.watch_beat + 4'(watch_in_slice)) &&
        (u_props.g_order.watch_ahead == '0 || u_props.g_order.watch_beat == '0)) :
        (32'(u_props.g_order.watch_beat) + 32'(watch_in_slice) == 32'(u_props.g_order.watch_len) + 1 &&
        (u_props.g_order.watch_ahead == '0 || u_props.g_order.watch_beat == '0))));
  end

endmodule
