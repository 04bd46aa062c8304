// AXI master port properties

module alf_axi_master_props
  import alf_pkg::*;
#(
    parameter int NUM_RD = 2,
    parameter int NUM_WR = 6,
    parameter logic [NUM_RD-1:0][AXI_ID_W-1:0] RD_IDS = '0,
    parameter logic [NUM_WR-1:0][AXI_ID_W-1:0] WR_IDS = '0,
    // Width of the write data field that carries a client and beat tag, 0 to skip the data checks
    parameter int CLIENT_TAG_W = 0,
    parameter bit CHECK_PORTS = 1'b1,
    parameter bit CHECK_ORDER = 1'b1,
    localparam int WR_IDX_W = (NUM_WR > 1) ? $clog2(NUM_WR) : 1,
    localparam int SEQ_W = (CLIENT_TAG_W > WR_IDX_W) ? CLIENT_TAG_W - WR_IDX_W : 1,
    localparam int BURST_BEATS = 16,
    localparam int RD_OUTSTANDING = 16,
    localparam int WR_OUTSTANDING = 32,
    localparam int OPEN_W = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  watch_pick,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready
);

  localparam int PAGE_BEATS = 64;
  localparam int BEAT_LSB = 6;

  logic w_fire;
  logic ar_fire;
  logic r_fire;

  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;

  // Previous cycle of each master channel
  logic aw_waiting;
  logic w_waiting;
  logic ar_waiting;
  logic [AXI_ID_W+AXI_ADDR_W+7:0] aw_held;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_held;
  logic [AXI_ID_W+AXI_ADDR_W+7:0] ar_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_waiting <= 1'b0;
      w_waiting <= 1'b0;
      ar_waiting <= 1'b0;
      aw_held <= '0;
      w_held <= '0;
      ar_held <= '0;
    end else begin
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      w_waiting <= m_axi_wvalid && !m_axi_wready;
      ar_waiting <= m_axi_arvalid && !m_axi_arready;
      aw_held <= {m_axi_awid, m_axi_awaddr, m_axi_awlen};
      w_held <= {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
      ar_held <= {m_axi_arid, m_axi_araddr, m_axi_arlen};
    end
  end

  if (CHECK_PORTS) begin : g_ports
    // Held valid and payload
    a_aw_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      !aw_waiting || (m_axi_awvalid && {m_axi_awid, m_axi_awaddr, m_axi_awlen} == aw_held));
    a_w_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      !w_waiting || (m_axi_wvalid && {m_axi_wdata, m_axi_wstrb, m_axi_wlast} == w_held));
    a_ar_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      !ar_waiting || (m_axi_arvalid && {m_axi_arid, m_axi_araddr, m_axi_arlen} == ar_held));

    // Bursts of at most 16 beats inside one 4 KB page
    a_aw_page :
    assert property (@(posedge clk) disable iff (!rst_n)
      !m_axi_awvalid || (m_axi_awlen < 8'(BURST_BEATS) &&
      32'(m_axi_awaddr[11:BEAT_LSB]) + 32'(m_axi_awlen) < PAGE_BEATS &&
      m_axi_awaddr[BEAT_LSB-1:0] == '0));
    a_ar_page :
    assert property (@(posedge clk) disable iff (!rst_n)
      !m_axi_arvalid || (m_axi_arlen < 8'(BURST_BEATS) &&
      32'(m_axi_araddr[11:BEAT_LSB]) + 32'(m_axi_arlen) < PAGE_BEATS &&
      m_axi_araddr[BEAT_LSB-1:0] == '0));

    // Read bursts in flight per client, counted at the port
    logic [NUM_RD-1:0][OPEN_W-1:0] reads_open;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) reads_open <= '0;
      else begin
        for (int c = 0; c < NUM_RD; c++) begin
          reads_open[c] <= reads_open[c] + OPEN_W'(ar_fire && m_axi_arid == RD_IDS[c]) -
            OPEN_W'(r_fire && m_axi_rlast && m_axi_rid == RD_IDS[c]);
        end
      end
    end

    for (genvar c = 0; c < NUM_RD; c++) begin : g_read_client
      a_reads_open :
      assert property (@(posedge clk) disable iff (!rst_n) reads_open[c] <= OPEN_W'(RD_OUTSTANDING));
    end
  end

  if (CHECK_ORDER) begin : g_order
    // Write bursts presented on AW and not yet finished on W
    logic aw_new;
    logic [OPEN_W-1:0] writes_open;

    assign aw_new = m_axi_awvalid && !aw_waiting;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) writes_open <= '0;
      else writes_open <= writes_open + OPEN_W'(aw_new) - OPEN_W'(w_fire && m_axi_wlast);
    end

    a_w_after_aw :
    assert property (@(posedge clk) disable iff (!rst_n)
      !w_fire || (writes_open != '0) && writes_open <= OPEN_W'(WR_OUTSTANDING + 2));

    // Follow one burst, picked freely, from its address to its last data beat, then pick again
    logic watch_armed;
    logic [OPEN_W-1:0] watch_ahead;
    logic [3:0] watch_len;
    logic [3:0] watch_beat;
    logic [AXI_ID_W-1:0] watch_id;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watch_armed <= 1'b0;
        watch_ahead <= '0;
        watch_len <= '0;
        watch_beat <= '0;
        watch_id <= '0;
      end else if (!watch_armed) begin
        if (aw_new && watch_pick) begin
          watch_armed <= 1'b1;
          watch_ahead <= writes_open - OPEN_W'(w_fire && m_axi_wlast);
          watch_len <= m_axi_awlen[3:0];
          watch_id <= m_axi_awid;
          watch_beat <= '0;
        end
      end else if (w_fire) begin
        if (watch_ahead != '0) begin
          if (m_axi_wlast) watch_ahead <= watch_ahead - 1'b1;
        end else begin
          watch_beat <= watch_beat + 1'b1;
          if (m_axi_wlast) watch_armed <= 1'b0;
        end
      end
    end

    a_w_beats :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(watch_armed && w_fire && watch_ahead == '0) ||
      (m_axi_wlast == (watch_beat == watch_len)));

    // Tagged write data: the client index above a beat count of that client
    if (CLIENT_TAG_W > 0) begin : g_tag
      logic [NUM_WR-1:0][SEQ_W-1:0] next_seq;
      logic [WR_IDX_W-1:0] w_client;
      logic [SEQ_W-1:0] w_seq;
      logic [WR_IDX_W-1:0] watch_client;

      assign w_client = m_axi_wdata[SEQ_W+:WR_IDX_W];
      assign w_seq = m_axi_wdata[SEQ_W-1:0];

      always_comb begin
        watch_client = '0;
        for (int c = 0; c < NUM_WR; c++) begin
          if (WR_IDS[c] == watch_id) watch_client = WR_IDX_W'(c);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) next_seq <= '0;
        else if (w_fire) next_seq[w_client] <= w_seq + 1'b1;
      end

      a_w_client_order :
      assert property (@(posedge clk) disable iff (!rst_n)
        !w_fire || (32'(w_client) < NUM_WR && w_seq == next_seq[w_client]));
      a_w_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(watch_armed && w_fire && watch_ahead == '0) ||
        (w_client == watch_client));
    end
  end

endmodule
