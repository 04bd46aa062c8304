// Reduced top netlist start from unknown state

`timescale 1ns / 1ps

module alf_top_xstart_tb;

  // Port sizes of alf_pkg, which Icarus cannot read
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXI_ID_W = 4;
  localparam int AXI_ADDR_W = 64;
  localparam int AXI_DATA_W = 512;
  localparam int AXI_STRB_W = 64;
  localparam int LLR_PER_BEAT = 64;
  localparam int LLR_IN_W = 8;
  localparam int REQ_ID_W = 8;
  localparam int REQ_CHECK_W = 16;
  localparam int REQ_USER_W = 24;
  localparam int QUEUE_W = 2;
  localparam int TAG_W = 32;

  // Registers of the Interface document and their reset values
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 16'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONFIG = 16'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 16'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_EPOCH = 16'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_Q1_DQ_SIZE = 16'h148;
  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h414C_4631;
  localparam logic [AXIL_DATA_W-1:0] CONFIG_SMALL = 32'h2000_0401;
  localparam logic [AXIL_DATA_W-1:0] DQ_SIZE_RESET = 32'd2;
  localparam logic [AXIL_DATA_W-1:0] EPOCH_WRITE = 32'h0000_00A5;

  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 400;
  localparam int ACCESS_TIMEOUT = 50;

  // Output groups in the order of the checks
  localparam int NUM_PORTS = 8;

  logic clk;
  logic rst_n;

  // Register port
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  // Memory port
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  // Streams
  logic llr_req_valid;
  logic llr_req_ready;
  logic [REQ_ID_W-1:0] llr_req_id;
  logic [REQ_CHECK_W-1:0] llr_req_check;
  logic [QUEUE_W-1:0] llr_req_queue;
  logic [TAG_W-1:0] llr_req_tag;
  logic [LLR_PER_BEAT*LLR_IN_W-1:0] s_llr_tdata;
  logic [LLR_PER_BEAT-1:0] s_llr_tkeep;
  logic s_llr_tlast;
  logic [REQ_USER_W-1:0] s_llr_tuser;
  logic s_llr_tvalid;
  logic s_llr_tready;
  logic bit_req_valid;
  logic bit_req_ready;
  logic [REQ_ID_W-1:0] bit_req_id;
  logic [REQ_CHECK_W-1:0] bit_req_check;
  logic [QUEUE_W-1:0] bit_req_queue;
  logic [TAG_W-1:0] bit_req_tag;
  logic [63:0] s_bit_tdata;
  logic s_bit_tlast;
  logic [REQ_USER_W-1:0] s_bit_tuser;
  logic s_bit_tvalid;
  logic s_bit_tready;
  logic [127:0] m_cod_tdata;
  logic m_cod_tlast;
  logic [39:0] m_cod_tuser;
  logic m_cod_tvalid;
  logic m_cod_tready;
  logic irq;

  alf_top_small dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .llr_req_valid (llr_req_valid),
      .llr_req_ready (llr_req_ready),
      .llr_req_id    (llr_req_id),
      .llr_req_check (llr_req_check),
      .llr_req_queue (llr_req_queue),
      .llr_req_tag   (llr_req_tag),
      .s_llr_tdata   (s_llr_tdata),
      .s_llr_tkeep   (s_llr_tkeep),
      .s_llr_tlast   (s_llr_tlast),
      .s_llr_tuser   (s_llr_tuser),
      .s_llr_tvalid  (s_llr_tvalid),
      .s_llr_tready  (s_llr_tready),
      .bit_req_valid (bit_req_valid),
      .bit_req_ready (bit_req_ready),
      .bit_req_id    (bit_req_id),
      .bit_req_check (bit_req_check),
      .bit_req_queue (bit_req_queue),
      .bit_req_tag   (bit_req_tag),
      .s_bit_tdata   (s_bit_tdata),
      .s_bit_tlast   (s_bit_tlast),
      .s_bit_tuser   (s_bit_tuser),
      .s_bit_tvalid  (s_bit_tvalid),
      .s_bit_tready  (s_bit_tready),
      .m_cod_tdata   (m_cod_tdata),
      .m_cod_tlast   (m_cod_tlast),
      .m_cod_tuser   (m_cod_tuser),
      .m_cod_tvalid  (m_cod_tvalid),
      .m_cod_tready  (m_cod_tready),
      .irq           (irq)
  );

  int passed;
  int failed;
  int access_failed;
  int cycle;
  bit checking;
  logic [AXIL_DATA_W-1:0] read_data;
  logic [1:0] read_resp;
  logic [1:0] write_resp;
  int unknown_cycles[NUM_PORTS];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Icarus returns a wrong $isunknown of a concatenation passed as a task argument, so test for
  // unknown bits with a reduction instead
  function automatic bit is_known(input logic [1023:0] value);
    return (^value) !== 1'bx;
  endfunction

  // Count a check of a register access and report the first failures
  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      access_failed++;
      if (access_failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic string port_name(int port);
    case (port)
      0: return "control outputs";
      1: return "register port payload";
      2: return "AW payload";
      3: return "W payload";
      4: return "AR payload";
      5: return "LLR request payload";
      6: return "bit request payload";
      default: return "coded stream payload";
    endcase
  endfunction

  // Count a check of one group of outputs, and report the first cycle in which it is unknown
  task automatic check_port(int port, bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (unknown_cycles[port] == 0) $display("FAIL cycle %0d: %s", cycle, what);
      unknown_cycles[port]++;
    end
  endtask

  // Every valid, ready and interrupt output, then every payload output
  task automatic check_outputs();
    check_port(0, is_known(
               {
                 s_axil_awready,
                 s_axil_wready,
                 s_axil_bvalid,
                 s_axil_arready,
                 s_axil_rvalid,
                 m_axi_awvalid,
                 m_axi_wvalid,
                 m_axi_bready,
                 m_axi_arvalid,
                 m_axi_rready,
                 llr_req_valid,
                 s_llr_tready,
                 bit_req_valid,
                 s_bit_tready,
                 m_cod_tvalid,
                 irq
               }
               ), $sformatf(
               "control outputs unknown: axil aw %b w %b b %b ar %b r %b, axi aw %b w %b b %b ar %b r %b, llr req %b tready %b, bit req %b tready %b, cod %b, irq %b",
               s_axil_awready,
               s_axil_wready,
               s_axil_bvalid,
               s_axil_arready,
               s_axil_rvalid,
               m_axi_awvalid,
               m_axi_wvalid,
               m_axi_bready,
               m_axi_arvalid,
               m_axi_rready,
               llr_req_valid,
               s_llr_tready,
               bit_req_valid,
               s_bit_tready,
               m_cod_tvalid,
               irq
               ));
    check_port(1, is_known({s_axil_bresp, s_axil_rresp, s_axil_rdata}), $sformatf(
               "register port payload unknown: bresp %b rresp %b rdata %h",
               s_axil_bresp,
               s_axil_rresp,
               s_axil_rdata
               ));
    check_port(2, is_known(
               {
                 m_axi_awid,
                 m_axi_awaddr,
                 m_axi_awlen,
                 m_axi_awsize,
                 m_axi_awburst,
                 m_axi_awlock,
                 m_axi_awcache,
                 m_axi_awprot,
                 m_axi_awqos
               }
               ), $sformatf(
               "AW payload unknown: id %h addr %h len %h", m_axi_awid, m_axi_awaddr, m_axi_awlen));
    check_port(3, is_known({m_axi_wdata, m_axi_wstrb, m_axi_wlast}), $sformatf(
               "W payload unknown: strb %h last %b", m_axi_wstrb, m_axi_wlast));
    check_port(4, is_known(
               {
                 m_axi_arid,
                 m_axi_araddr,
                 m_axi_arlen,
                 m_axi_arsize,
                 m_axi_arburst,
                 m_axi_arlock,
                 m_axi_arcache,
                 m_axi_arprot,
                 m_axi_arqos
               }
               ), $sformatf(
               "AR payload unknown: id %h addr %h len %h", m_axi_arid, m_axi_araddr, m_axi_arlen));
    check_port(5, is_known({llr_req_id, llr_req_check, llr_req_queue, llr_req_tag}), $sformatf(
               "LLR request payload unknown: id %h check %h queue %h tag %h",
               llr_req_id,
               llr_req_check,
               llr_req_queue,
               llr_req_tag
               ));
    check_port(6, is_known({bit_req_id, bit_req_check, bit_req_queue, bit_req_tag}), $sformatf(
               "bit request payload unknown: id %h check %h queue %h tag %h",
               bit_req_id,
               bit_req_check,
               bit_req_queue,
               bit_req_tag
               ));
    check_port(7, is_known({m_cod_tdata, m_cod_tlast, m_cod_tuser}), $sformatf(
               "coded stream payload unknown: last %b user %h", m_cod_tlast, m_cod_tuser));
  endtask

  // Check the outputs a little after each rising edge once reset has ended
  always @(posedge clk) begin
    #0.2;
    if (checking) check_outputs();
  end

  // Drive every input that carries no transfer, with unknown payloads
  task automatic drive_idle();
    s_axil_awaddr = 'x;
    s_axil_awprot = 'x;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = 'x;
    s_axil_wstrb = 'x;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = 'x;
    s_axil_arprot = 'x;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_bid = 'x;
    m_axi_bresp = 'x;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b1;
    m_axi_rid = 'x;
    m_axi_rdata = 'x;
    m_axi_rresp = 'x;
    m_axi_rlast = 'x;
    m_axi_rvalid = 1'b0;
    llr_req_ready = 1'b1;
    s_llr_tdata = 'x;
    s_llr_tkeep = 'x;
    s_llr_tlast = 'x;
    s_llr_tuser = 'x;
    s_llr_tvalid = 1'b0;
    bit_req_ready = 1'b1;
    s_bit_tdata = 'x;
    s_bit_tlast = 'x;
    s_bit_tuser = 'x;
    s_bit_tvalid = 1'b0;
    m_cod_tready = 1'b1;
  endtask

  // Sample a handshake input just before the rising edge. Call at a falling edge.
  task automatic sample_before_edge(output logic [4:0] seen);
    #0.8;
    seen = {
      s_axil_awvalid && s_axil_awready === 1'b1,
      s_axil_wvalid && s_axil_wready === 1'b1,
      s_axil_bready && s_axil_bvalid === 1'b1,
      s_axil_arvalid && s_axil_arready === 1'b1,
      s_axil_rready && s_axil_rvalid === 1'b1
    };
    read_data = s_axil_rdata;
    read_resp = s_axil_rresp;
    write_resp = s_axil_bresp;
    @(negedge clk);
  endtask

  // Read one register and compare it with its expected value
  task automatic read_register(input logic [AXIL_ADDR_W-1:0] address,
                               input logic [AXIL_DATA_W-1:0] expected, input string name);
    logic [4:0] seen;
    int waited;
    s_axil_araddr = address;
    s_axil_arprot = 3'b000;
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b1;
    seen = '0;
    for (waited = 0; waited < ACCESS_TIMEOUT && !seen[1]; waited++) begin
      sample_before_edge(seen);
      if (seen[1]) begin
        s_axil_araddr  = 'x;
        s_axil_arprot  = 'x;
        s_axil_arvalid = 1'b0;
      end
    end
    check(seen[1], $sformatf("%s read address accepted within %0d cycles", name, ACCESS_TIMEOUT));
    seen = '0;
    for (waited = 0; waited < ACCESS_TIMEOUT && !seen[0]; waited++) sample_before_edge(seen);
    check(seen[0], $sformatf("%s read data within %0d cycles", name, ACCESS_TIMEOUT));
    check(is_known({read_data, read_resp}), $sformatf(
          "%s reads known data: 0x%h resp %b", name, read_data, read_resp));
    check(read_data === expected && read_resp === 2'b00, $sformatf(
          "%s reads 0x%h resp %b, expected 0x%h", name, read_data, read_resp, expected));
    $display("cycle %0d: %s reads 0x%h resp %b", cycle, name, read_data, read_resp);
  endtask

  // Write one register and check the response
  task automatic write_register(input logic [AXIL_ADDR_W-1:0] address,
                                input logic [AXIL_DATA_W-1:0] value, input string name);
    logic [4:0] seen;
    int waited;
    s_axil_awaddr  = address;
    s_axil_awprot  = 3'b000;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = value;
    s_axil_wstrb   = 4'hF;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    for (waited = 0; waited < ACCESS_TIMEOUT && (s_axil_awvalid || s_axil_wvalid); waited++) begin
      sample_before_edge(seen);
      if (seen[4]) begin
        s_axil_awaddr  = 'x;
        s_axil_awprot  = 'x;
        s_axil_awvalid = 1'b0;
      end
      if (seen[3]) begin
        s_axil_wdata  = 'x;
        s_axil_wstrb  = 'x;
        s_axil_wvalid = 1'b0;
      end
    end
    check(!s_axil_awvalid && !s_axil_wvalid, $sformatf(
          "%s write address and data accepted within %0d cycles", name, ACCESS_TIMEOUT));
    seen = '0;
    for (waited = 0; waited < ACCESS_TIMEOUT && !seen[2]; waited++) sample_before_edge(seen);
    check(seen[2] && write_resp === 2'b00, $sformatf("%s write response %b", name, write_resp));
    $display("cycle %0d: %s written with 0x%h", cycle, name, value);
  endtask

  // Count cycles at every falling edge
  always @(negedge clk) cycle++;

  initial begin
    $display(
        "reduced top netlist start from unknown state: %0d reset cycles, %0d cycles after reset",
        RESET_CYCLES, RUN_CYCLES);
    passed = 0;
    failed = 0;
    access_failed = 0;
    cycle = 0;
    checking = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) unknown_cycles[port] = 0;

    // Hold every input unknown except reset, which is asserted from the start
    rst_n = 1'b0;
    drive_idle();
    {s_axil_awvalid, s_axil_wvalid, s_axil_bready, s_axil_arvalid, s_axil_rready} = 'x;
    {m_axi_awready, m_axi_wready, m_axi_bvalid, m_axi_arready, m_axi_rvalid} = 'x;
    {llr_req_ready, s_llr_tvalid, bit_req_ready, s_bit_tvalid, m_cod_tready} = 'x;
    repeat (RESET_CYCLES - 1) @(negedge clk);

    // Drive the controls idle, then release reset between clock edges
    drive_idle();
    @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
    $display("cycle %0d: reset released, checking every output from the next rising edge", cycle);
    $fflush();

    // Stay idle, then read and write a few registers, then stay idle again
    repeat (RUN_CYCLES / 2) @(negedge clk);
    $display("cycle %0d: %0d passed, %0d failed while idle", cycle, passed, failed);
    $fflush();
    read_register(REG_ID, ID_VALUE, "ID");
    read_register(REG_CONFIG, CONFIG_SMALL, "CONFIG");
    read_register(REG_IRQ_STATUS, '0, "IRQ_STATUS");
    read_register(REG_Q1_DQ_SIZE, DQ_SIZE_RESET, "Q1 DQ_SIZE");
    read_register(REG_EPOCH, '0, "EPOCH");
    write_register(REG_EPOCH, EPOCH_WRITE, "EPOCH");
    read_register(REG_EPOCH, EPOCH_WRITE, "EPOCH");
    drive_idle();
    while (cycle < RESET_CYCLES + RUN_CYCLES) @(negedge clk);

    checking = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++)
    if (unknown_cycles[port] != 0)
      $display("%s unknown in %0d cycles after reset", port_name(port), unknown_cycles[port]);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
