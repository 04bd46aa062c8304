// AXI master port properties in simulation

// Client data carries no tag here, so the data checks are left out and every burst after the
// last one followed is picked
bind alf_axi_master alf_axi_master_props #(
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR),
    .RD_IDS(RD_IDS),
    .WR_IDS(WR_IDS),
    .CLIENT_TAG_W(0)
) u_port_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .watch_pick   (1'b1),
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
