// Host register proof harness

module alf_host_regs_formal
  import alf_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [            2:0] s_axil_awprot,
    input logic                   s_axil_awvalid,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [            3:0] s_axil_wstrb,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_bready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [            2:0] s_axil_arprot,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_rready,

    input alf_queue_sts_t qsts           [NUM_QUEUES],
    input logic           cpl_event_valid,
    input alf_cpl_event_t cpl_event,
    input logic           llr_drop_event,
    input logic           bit_drop_event
);

  logic                             s_axil_awready;
  logic                             s_axil_wready;
  logic           [            1:0] s_axil_bresp;
  logic                             s_axil_bvalid;
  logic                             s_axil_arready;
  logic           [AXIL_DATA_W-1:0] s_axil_rdata;
  logic           [            1:0] s_axil_rresp;
  logic                             s_axil_rvalid;
  alf_queue_cfg_t                   qcfg           [NUM_QUEUES];
  alf_pset_t                        psets          [ NUM_PSETS];
  logic           [           15:0] lead_time;
  logic           [           23:0] input_timeout;
  logic           [            7:0] epoch;
  logic                             irq;

  alf_host_regs #(
      .CFG(ALF_CFG_SMALL)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .qcfg           (qcfg),
      .qsts           (qsts),
      .psets          (psets),
      .lead_time      (lead_time),
      .input_timeout  (input_timeout),
      .epoch          (epoch),
      .cpl_event_valid(cpl_event_valid),
      .cpl_event      (cpl_event),
      .llr_drop_event (llr_drop_event),
      .bit_drop_event (bit_drop_event),
      .irq            (irq)
  );

  // Start in reset
  logic init_done = 1'b0;

  always_ff @(posedge clk) init_done <= 1'b1;

  always_comb begin
    if (!init_done) assume (!rst_n);
  end

  alf_host_regs_props u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .aw_held       (u_dut.aw_held),
      .w_held        (u_dut.w_held),
      .ar_held       (u_dut.ar_held)
  );

endmodule
