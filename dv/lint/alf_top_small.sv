// Reduced test configuration of the top level

module alf_top_small
  import alf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // Memory port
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
    output logic                  m_axi_rready,

    // LLR input requests and stream
    output logic                               llr_req_valid,
    input  logic                               llr_req_ready,
    output logic [                REQ_ID_W-1:0] llr_req_id,
    output logic [             REQ_CHECK_W-1:0] llr_req_check,
    output logic [                 QUEUE_W-1:0] llr_req_queue,
    output logic [                   TAG_W-1:0] llr_req_tag,
    input  logic [LLR_PER_BEAT*LLR_IN_W-1:0] s_llr_tdata,
    input  logic [            LLR_PER_BEAT-1:0] s_llr_tkeep,
    input  logic                               s_llr_tlast,
    input  logic [              REQ_USER_W-1:0] s_llr_tuser,
    input  logic                               s_llr_tvalid,
    output logic                               s_llr_tready,

    // Encoder input requests, bit stream and coded stream
    output logic                   bit_req_valid,
    input  logic                   bit_req_ready,
    output logic [   REQ_ID_W-1:0] bit_req_id,
    output logic [REQ_CHECK_W-1:0] bit_req_check,
    output logic [    QUEUE_W-1:0] bit_req_queue,
    output logic [      TAG_W-1:0] bit_req_tag,
    input  logic [           63:0] s_bit_tdata,
    input  logic                   s_bit_tlast,
    input  logic [ REQ_USER_W-1:0] s_bit_tuser,
    input  logic                   s_bit_tvalid,
    output logic                   s_bit_tready,
    output logic [          127:0] m_cod_tdata,
    output logic                   m_cod_tlast,
    output logic [           39:0] m_cod_tuser,
    output logic                   m_cod_tvalid,
    input  logic                   m_cod_tready,

    output logic irq
);

  alf_top #(
      .CFG(ALF_CFG_SMALL)
  ) u_top (.*);

endmodule
