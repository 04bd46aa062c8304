// Shared AXI4 master

module alf_axi_master
  import alf_pkg::*;
#(
    parameter int NUM_RD = 2,
    parameter int NUM_WR = 6,
    parameter logic [NUM_RD-1:0][AXI_ID_W-1:0] RD_IDS = '0,
    parameter logic [NUM_WR-1:0][AXI_ID_W-1:0] WR_IDS = '0,
    parameter type mem_req_t = alf_mem_req_t,
    parameter type mem_rd_rsp_t = alf_mem_rd_rsp_t,
    parameter type mem_wr_dat_t = alf_mem_wr_dat_t,
    parameter type mem_wr_rsp_t = alf_mem_wr_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic        [NUM_RD-1:0] rd_req_valid,
    output logic        [NUM_RD-1:0] rd_req_ready,
    input  mem_req_t                 rd_req      [NUM_RD],
    output logic        [NUM_RD-1:0] rd_rsp_valid,
    input  logic        [NUM_RD-1:0] rd_rsp_ready,
    output mem_rd_rsp_t              rd_rsp      [NUM_RD],
    input  logic        [NUM_WR-1:0] wr_req_valid,
    output logic        [NUM_WR-1:0] wr_req_ready,
    input  mem_req_t                 wr_req      [NUM_WR],
    input  logic        [NUM_WR-1:0] wr_dat_valid,
    output logic        [NUM_WR-1:0] wr_dat_ready,
    input  mem_wr_dat_t              wr_dat      [NUM_WR],
    output logic        [NUM_WR-1:0] wr_rsp_valid,
    input  logic        [NUM_WR-1:0] wr_rsp_ready,
    output mem_wr_rsp_t              wr_rsp      [NUM_WR],

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  // Read bursts in flight per read client, write bursts in flight in all
  localparam int RD_OUTSTANDING = 16;
  localparam int RD_CNT_W = $clog2(RD_OUTSTANDING + 1);
  localparam int OUTSTANDING = 32;
  localparam int OUT_W = $clog2(OUTSTANDING + 1);
  localparam int RD_TOTAL = NUM_RD * RD_OUTSTANDING;
  localparam int RD_OUT_W = $clog2(RD_TOTAL + 1);
  localparam int RD_IDX_W = (NUM_RD > 1) ? $clog2(NUM_RD) : 1;
  localparam int WR_IDX_W = (NUM_WR > 1) ? $clog2(NUM_WR) : 1;
  localparam logic [2:0] BEAT_SIZE = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_ATTR = 4'b0011;

  typedef struct packed {
    logic [WR_IDX_W-1:0] client;
    logic [3:0]          len;
    logic                final_burst;
  } w_order_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_beat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } r_beat_t;

  logic ports_on;

  // Hold every ready low until reset has been released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ports_on <= 1'b0;
    else ports_on <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Read address path
  // ---------------------------------------------------------------------------

  logic [  NUM_RD-1:0]                 rd_burst_valid;
  logic [  NUM_RD-1:0][AXI_ADDR_W-1:0] rd_burst_addr;
  logic [  NUM_RD-1:0][           3:0] rd_burst_len;
  logic [  NUM_RD-1:0]                 rd_burst_final;
  logic [  NUM_RD-1:0]                 rd_grant;
  logic [RD_IDX_W-1:0]                 rd_grant_index;
  logic                                rd_grant_valid;
  logic                                ar_load;
  logic [RD_OUT_W-1:0]                 rd_outstanding;
  logic [  NUM_RD-1:0]                 rd_credit;
  logic [  NUM_RD-1:0]                 rd_request;
  logic                                rd_retire;
  logic [  NUM_RD-1:0]                 rd_track_valid;
  logic [  NUM_RD-1:0]                 rd_track_final;
  logic [  NUM_RD-1:0]                 rd_track_pop;
  logic [  NUM_RD-1:0]                 rd_track_ready;
  logic [  NUM_RD-1:0][  RD_CNT_W-1:0] rd_track_count;

  for (genvar c = 0; c < NUM_RD; c++) begin : g_rd_split
    alf_axi_splitter #(
        .mem_req_t(mem_req_t)
    ) u_splitter (
        .clk        (clk),
        .rst_n      (rst_n),
        .accept_en  (ports_on),
        .req_valid  (rd_req_valid[c]),
        .req_ready  (rd_req_ready[c]),
        .req        (rd_req[c]),
        .burst_valid(rd_burst_valid[c]),
        .burst_addr (rd_burst_addr[c]),
        .burst_len  (rd_burst_len[c]),
        .burst_final(rd_burst_final[c]),
        .burst_take (ar_load && rd_grant[c])
    );
  end

  // Each read client has its own bursts in flight, so one client never starves the other
  always_comb begin
    for (int c = 0; c < NUM_RD; c++) begin
      rd_credit[c]  = (rd_track_count[c] < RD_CNT_W'(RD_OUTSTANDING));
      rd_request[c] = rd_burst_valid[c] && rd_credit[c];
    end
  end

  alf_axi_rr_arb #(
      .N(NUM_RD)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (rd_request),
      .take       (ar_load),
      .grant_valid(rd_grant_valid),
      .grant      (rd_grant),
      .grant_index(rd_grant_index)
  );

  assign ar_load = rd_grant_valid && (!m_axi_arvalid || m_axi_arready);

  logic [  AXI_ID_W-1:0] ar_pick_id;
  logic [AXI_ADDR_W-1:0] ar_pick_addr;
  logic [           3:0] ar_pick_len;

  // Select the granted burst with the one-hot grant, so no index runs past the last client
  always_comb begin
    ar_pick_id   = '0;
    ar_pick_addr = '0;
    ar_pick_len  = '0;
    for (int c = 0; c < NUM_RD; c++) begin
      if (rd_grant[c]) begin
        ar_pick_id   = RD_IDS[c];
        ar_pick_addr = rd_burst_addr[c];
        ar_pick_len  = rd_burst_len[c];
      end
    end
  end

  // Register the read address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_arid <= '0;
      m_axi_araddr <= '0;
      m_axi_arlen <= '0;
    end else if (ar_load) begin
      m_axi_arvalid <= 1'b1;
      m_axi_arid <= ar_pick_id;
      m_axi_araddr <= ar_pick_addr;
      m_axi_arlen <= 8'(ar_pick_len);
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  assign m_axi_arsize  = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = CACHE_ATTR;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'd0;

  // Count bursts in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_outstanding <= '0;
    else rd_outstanding <= rd_outstanding + RD_OUT_W'(ar_load) - RD_OUT_W'(rd_retire);
  end

  // Track which burst ends each client request
  for (genvar c = 0; c < NUM_RD; c++) begin : g_rd_track
    alf_fifo #(
        .T    (logic),
        .DEPTH(RD_OUTSTANDING)
    ) u_track (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ar_load && rd_grant[c]),
        .in_ready (rd_track_ready[c]),
        .in_data  (rd_burst_final[c]),
        .out_valid(rd_track_valid[c]),
        .out_ready(rd_track_pop[c]),
        .out_data (rd_track_final[c]),
        .count    (rd_track_count[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Read data path
  // ---------------------------------------------------------------------------

  r_beat_t              r_in;
  r_beat_t              r_head;
  logic                 r_in_ready;
  logic                 r_head_valid;
  logic                 r_head_ready;
  logic    [NUM_RD-1:0] r_match;

  assign r_in = '{id: m_axi_rid, data: m_axi_rdata, resp: m_axi_rresp, last: m_axi_rlast};
  assign m_axi_rready = ports_on && r_in_ready;

  alf_axi_slice #(
      .T(r_beat_t)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid && ports_on),
      .in_ready (r_in_ready),
      .in_data  (r_in),
      .out_valid(r_head_valid),
      .out_ready(r_head_ready),
      .out_data (r_head)
  );

  // Route each beat to the client that owns its ID
  always_comb begin
    for (int c = 0; c < NUM_RD; c++) begin
      r_match[c] = (r_head.id == RD_IDS[c]);
      rd_rsp_valid[c] = r_head_valid && r_match[c];
      rd_rsp[c].data = r_head.data;
      rd_rsp[c].err = r_head.resp[1];
      rd_rsp[c].last = r_head.last && rd_track_final[c];
      rd_track_pop[c] = r_head_valid && r_match[c] && rd_rsp_ready[c] && r_head.last;
    end
  end

  // Beats of an unknown ID are dropped
  assign r_head_ready = ((r_match & rd_rsp_ready) != '0) || (r_match == '0);
  assign rd_retire = r_head_valid && r_head_ready && r_head.last && (r_match != '0);

  // ---------------------------------------------------------------------------
  // Write address path
  // ---------------------------------------------------------------------------

  localparam int RSP_DEPTH = OUTSTANDING;
  localparam int RSP_W = $clog2(RSP_DEPTH + 1);

  logic     [  NUM_WR-1:0]                 wr_burst_valid;
  logic     [  NUM_WR-1:0][AXI_ADDR_W-1:0] wr_burst_addr;
  logic     [  NUM_WR-1:0][           3:0] wr_burst_len;
  logic     [  NUM_WR-1:0]                 wr_burst_final;
  logic     [  NUM_WR-1:0]                 wr_grant;
  logic     [WR_IDX_W-1:0]                 wr_grant_index;
  logic                                    wr_grant_valid;
  logic                                    aw_load;
  logic     [   OUT_W-1:0]                 wr_outstanding;
  logic                                    wr_retire;
  logic     [  NUM_WR-1:0][     RSP_W-1:0] rsp_pending;
  logic     [  NUM_WR-1:0]                 rsp_credit;
  w_order_t                                w_order_in;
  w_order_t                                w_order_head;
  logic                                    w_order_valid;
  logic                                    w_order_pop;
  logic                                    w_order_ready;
  logic     [   OUT_W-1:0]                 w_order_count;

  for (genvar c = 0; c < NUM_WR; c++) begin : g_wr_split
    assign rsp_credit[c] = ports_on && (rsp_pending[c] < RSP_W'(RSP_DEPTH));

    alf_axi_splitter #(
        .mem_req_t(mem_req_t)
    ) u_splitter (
        .clk        (clk),
        .rst_n      (rst_n),
        .accept_en  (rsp_credit[c]),
        .req_valid  (wr_req_valid[c]),
        .req_ready  (wr_req_ready[c]),
        .req        (wr_req[c]),
        .burst_valid(wr_burst_valid[c]),
        .burst_addr (wr_burst_addr[c]),
        .burst_len  (wr_burst_len[c]),
        .burst_final(wr_burst_final[c]),
        .burst_take (aw_load && wr_grant[c])
    );
  end

  alf_axi_rr_arb #(
      .N(NUM_WR)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (wr_burst_valid),
      .take       (aw_load),
      .grant_valid(wr_grant_valid),
      .grant      (wr_grant),
      .grant_index(wr_grant_index)
  );

  assign aw_load = wr_grant_valid && (!m_axi_awvalid || m_axi_awready) &&
      (wr_outstanding < OUT_W'(OUTSTANDING));

  logic [  AXI_ID_W-1:0] aw_pick_id;
  logic [AXI_ADDR_W-1:0] aw_pick_addr;
  logic [           3:0] aw_pick_len;
  logic                  aw_pick_final;

  // Select the granted burst with the one-hot grant
  always_comb begin
    aw_pick_id    = '0;
    aw_pick_addr  = '0;
    aw_pick_len   = '0;
    aw_pick_final = 1'b0;
    for (int c = 0; c < NUM_WR; c++) begin
      if (wr_grant[c]) begin
        aw_pick_id    = WR_IDS[c];
        aw_pick_addr  = wr_burst_addr[c];
        aw_pick_len   = wr_burst_len[c];
        aw_pick_final = wr_burst_final[c];
      end
    end
  end

  // Register the write address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awid <= '0;
      m_axi_awaddr <= '0;
      m_axi_awlen <= '0;
    end else if (aw_load) begin
      m_axi_awvalid <= 1'b1;
      m_axi_awid <= aw_pick_id;
      m_axi_awaddr <= aw_pick_addr;
      m_axi_awlen <= 8'(aw_pick_len);
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  assign m_axi_awsize  = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = CACHE_ATTR;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'd0;

  // Count bursts in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_outstanding <= '0;
    else wr_outstanding <= wr_outstanding + OUT_W'(aw_load) - OUT_W'(wr_retire);
  end

  // Queue bursts for the data channel in address order
  assign w_order_in = '{client: wr_grant_index, len: aw_pick_len, final_burst: aw_pick_final};

  alf_fifo #(
      .T    (w_order_t),
      .DEPTH(OUTSTANDING)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_load),
      .in_ready (w_order_ready),
      .in_data  (w_order_in),
      .out_valid(w_order_valid),
      .out_ready(w_order_pop),
      .out_data (w_order_head),
      .count    (w_order_count)
  );

  // ---------------------------------------------------------------------------
  // Write data path
  // ---------------------------------------------------------------------------

  logic    [3:0] w_beat;
  logic          w_in_ready;
  logic          w_push;
  w_beat_t       w_in;
  w_beat_t       w_out;

  // Select the data of the client that owns the head burst
  always_comb begin
    w_in   = '0;
    w_push = 1'b0;
    for (int c = 0; c < NUM_WR; c++) begin
      wr_dat_ready[c] = ports_on && w_order_valid && w_in_ready &&
          (w_order_head.client == WR_IDX_W'(c));
      if (w_order_head.client == WR_IDX_W'(c)) begin
        w_in.data = wr_dat[c].data;
        w_in.strb = wr_dat[c].strb;
        w_push = wr_dat_valid[c] && wr_dat_ready[c];
      end
    end
    w_in.last = (w_beat == w_order_head.len);
  end

  assign w_order_pop = w_push && w_in.last;

  // Count beats within the head burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_beat <= '0;
    else if (w_push) w_beat <= w_in.last ? 4'd0 : w_beat + 4'd1;
  end

  alf_axi_slice #(
      .T(w_beat_t)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  // Zero the W payload while WVALID is low. The slice registers have no reset, and a gate
  // at the port costs fewer cells than a reset on all 577 of them.
  assign m_axi_wdata = m_axi_wvalid ? w_out.data : '0;
  assign m_axi_wstrb = m_axi_wvalid ? w_out.strb : '0;
  assign m_axi_wlast = m_axi_wvalid && w_out.last;

  // ---------------------------------------------------------------------------
  // Write response path
  // ---------------------------------------------------------------------------

  logic                           b_valid;
  logic [AXI_ID_W-1:0]            b_id;
  logic                           b_err;
  logic [  NUM_WR-1:0]            b_match;
  logic [  NUM_WR-1:0]            wr_track_valid;
  logic [  NUM_WR-1:0]            wr_track_final;
  logic [  NUM_WR-1:0]            wr_track_pop;
  logic [  NUM_WR-1:0]            wr_track_ready;
  logic [  NUM_WR-1:0][OUT_W-1:0] wr_track_count;
  logic [  NUM_WR-1:0][RSP_W-1:0] rsp_count;
  logic [  NUM_WR-1:0]            err_sticky;
  logic [  NUM_WR-1:0]            rsp_push;
  logic [  NUM_WR-1:0]            rsp_push_ready;
  logic [  NUM_WR-1:0]            rsp_fifo_err;

  // Take every response, the per-client queues always have room
  assign m_axi_bready = ports_on;

  // Only bit 1 of a response separates SLVERR and DECERR from OKAY and EXOKAY
  logic b_resp_unused;
  assign b_resp_unused = m_axi_bresp[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_id <= '0;
      b_err <= 1'b0;
    end else begin
      b_valid <= m_axi_bvalid && m_axi_bready;
      b_id <= m_axi_bid;
      b_err <= m_axi_bresp[1];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_WR; c++) begin
      b_match[c] = b_valid && (b_id == WR_IDS[c]);
      wr_track_pop[c] = b_match[c];
      rsp_push[c] = b_match[c] && wr_track_final[c];
    end
  end

  assign wr_retire = (b_match != '0);

  for (genvar c = 0; c < NUM_WR; c++) begin : g_wr_track
    logic rsp_out_valid;
    logic rsp_out_err;
    logic rsp_taken;
    logic req_taken;

    alf_fifo #(
        .T    (logic),
        .DEPTH(OUTSTANDING)
    ) u_track (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (aw_load && wr_grant[c]),
        .in_ready (wr_track_ready[c]),
        .in_data  (wr_burst_final[c]),
        .out_valid(wr_track_valid[c]),
        .out_ready(wr_track_pop[c]),
        .out_data (wr_track_final[c]),
        .count    (wr_track_count[c])
    );

    // Gather errors over the bursts of one request
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) err_sticky[c] <= 1'b0;
      else if (b_match[c]) err_sticky[c] <= wr_track_final[c] ? 1'b0 : (err_sticky[c] || b_err);
    end

    assign rsp_fifo_err[c] = err_sticky[c] || b_err;

    alf_fifo #(
        .T    (logic),
        .DEPTH(RSP_DEPTH)
    ) u_rsp (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rsp_push[c]),
        .in_ready (rsp_push_ready[c]),
        .in_data  (rsp_fifo_err[c]),
        .out_valid(rsp_out_valid),
        .out_ready(wr_rsp_ready[c]),
        .out_data (rsp_out_err),
        .count    (rsp_count[c])
    );

    assign wr_rsp_valid[c] = rsp_out_valid;
    assign wr_rsp[c].err = rsp_out_err;

    // Reserve a response slot for every accepted request
    assign req_taken = wr_req_valid[c] && wr_req_ready[c];
    assign rsp_taken = rsp_out_valid && wr_rsp_ready[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) rsp_pending[c] <= '0;
      else rsp_pending[c] <= rsp_pending[c] + RSP_W'(req_taken) - RSP_W'(rsp_taken);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [7:0] w_port_beat;
  logic [7:0] aw_lens        [$];
  logic [7:0] w_lens         [$];
  logic       w_len_mismatch;
  logic [2:0] r_stray;

  // Pair AW lengths with W burst lengths as seen at the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_port_beat <= '0;
      aw_lens.delete();
      w_lens.delete();
      w_len_mismatch <= 1'b0;
    end else begin
      w_len_mismatch <= 1'b0;
      if (m_axi_awvalid && m_axi_awready) aw_lens.push_back(m_axi_awlen);
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_lens.push_back(w_port_beat);
          w_port_beat <= '0;
        end else begin
          w_port_beat <= w_port_beat + 8'd1;
        end
      end
      if (aw_lens.size() > 0 && w_lens.size() > 0) begin
        w_len_mismatch <= (aw_lens[0] != w_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
    end
  end

  // Flag read data for a client with no burst in flight
  always_comb begin
    r_stray = '0;
    for (int c = 0; c < NUM_RD; c++) begin
      if (rd_rsp_valid[c] && !rd_track_valid[c]) r_stray[0] = 1'b1;
    end
  end

  // Address channels
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
                   $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
                   $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
                   $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_w_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !m_axi_wvalid |-> m_axi_wdata == '0 && m_axi_wstrb == '0 && !m_axi_wlast);
  a_aw_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> 32'(m_axi_awaddr[11:6]) + 32'(m_axi_awlen) < 64);
  a_ar_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> 32'(m_axi_araddr[11:6]) + 32'(m_axi_arlen) < 64);
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen < 8'd16);
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen < 8'd16);
  a_w_len_match :
  assert property (@(posedge clk) disable iff (!rst_n) !w_len_mismatch);
  a_w_burst_max :
  assert property (@(posedge clk) disable iff (!rst_n) w_port_beat < 8'd16);

  // Outstanding counters
  a_rd_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rd_retire |-> rd_outstanding != '0);
  a_wr_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_retire |-> wr_outstanding != '0);
  a_rd_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rd_outstanding <= RD_OUT_W'(RD_TOTAL));
  a_wr_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wr_outstanding <= OUT_W'(OUTSTANDING));
  a_w_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_load |-> w_order_ready);
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_push & ~rsp_push_ready) == '0);
  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_retire || !b_valid);
  a_b_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) (b_match & ~wr_track_valid) == '0);
  a_r_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) r_stray == '0);
  a_track_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (ar_load |-> (rd_grant & ~rd_track_ready) == '0) and
                   (aw_load |-> (wr_grant & ~wr_track_ready) == '0));
  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (rd_grant_valid |-> rd_grant[rd_grant_index]) and
                   (wr_grant_valid |-> wr_grant[wr_grant_index]));
  a_w_order_count :
  assert property (@(posedge clk) disable iff (!rst_n) w_order_count <= wr_outstanding);
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) r_head_valid |-> r_match != '0);

  for (genvar c = 0; c < NUM_RD; c++) begin : g_rd_count
    a_rd_track_count :
    assert property (@(posedge clk) disable iff (!rst_n)
                     RD_OUT_W'(rd_track_count[c]) <= rd_outstanding &&
                     rd_track_count[c] <= RD_CNT_W'(RD_OUTSTANDING));
  end

  // Client data ends with the final beat of its request
  for (genvar c = 0; c < NUM_WR; c++) begin : g_wr_last
    a_wr_track_count :
    assert property (@(posedge clk) disable iff (!rst_n) wr_track_count[c] <= wr_outstanding);
    a_rsp_count :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_count[c] <= rsp_pending[c]);
    a_wr_last :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wr_dat_valid[c] && wr_dat_ready[c] |->
                     wr_dat[c].last == (w_beat == w_order_head.len && w_order_head.final_burst));
  end

  // Judge the ports in reset only after the flops have seen a reset event. Before the first
  // fall of rst_n or the first clock edge in reset they hold the simulator's initial values,
  // which the level-sensitive reset of the silicon never shows.
  logic reset_applied;
  initial reset_applied = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // Nothing offered during reset
  a_reset_quiet :
  assert property (@(posedge clk)
                   !rst_n && reset_applied |-> !m_axi_awvalid && !m_axi_arvalid && !m_axi_wvalid &&
                   !m_axi_bready && !m_axi_rready && rd_req_ready == '0 &&
                   wr_req_ready == '0 && rd_rsp_valid == '0 && wr_rsp_valid == '0 &&
                   wr_dat_ready == '0);
`endif

endmodule
