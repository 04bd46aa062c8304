// Register file and AXI4-Lite slave

module alf_host_regs
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP
) (
    input  logic                   clk,
    input  logic                   rst_n,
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

    output alf_queue_cfg_t                       qcfg           [NUM_QUEUES],
    input  alf_queue_sts_t                       qsts           [NUM_QUEUES],
    output alf_pset_t                            psets          [ NUM_PSETS],
    output logic           [               15:0] lead_time,
    output logic           [               23:0] input_timeout,
    output logic           [                7:0] epoch,
    input  logic                                 cpl_event_valid,
    input  alf_cpl_event_t                       cpl_event,
    input  logic           [               31:0] drop_count,
    output logic                                 drop_clear,
    input  logic           [NUM_QUEUES-1:0][3:0][31:0] q_counters,
    output logic           [NUM_QUEUES-1:0][3:0] q_counter_clear,
    output logic                                 irq
);

endmodule
