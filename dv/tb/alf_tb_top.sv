// Top-level testbench


module alf_tb_top;
  import alf_pkg::*;

`ifdef ALF_TB_SHIP
  localparam alf_cfg_t CFG = ALF_CFG_SHIP;
`else
  localparam alf_cfg_t CFG = ALF_CFG_SMALL;
`endif

  localparam int RESET_QUIET_EDGES = 3;

  logic clk;
  logic rst_n;
  logic [1:0] edges_since_reset;

  alf_ctl_if ctl (.clk(clk));

  assign rst_n = ctl.rst_n;

  alf_axil_if axil (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alf_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alf_stream_if stream (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Clock near 533 MHz
  initial begin
    clk = 1'b0;
    forever #0.938 clk = ~clk;
  end

  // Cycle count for the test classes
  always @(posedge clk) alf_tb_pkg::now_cycle <= alf_tb_pkg::now_cycle + 1;

  // Edges since reset release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges_since_reset <= '0;
    else if (edges_since_reset != 2'd3) edges_since_reset <= edges_since_reset + 2'd1;
  end

  alf_top #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .m_axi_awid    (axi.awid),
      .m_axi_awaddr  (axi.awaddr),
      .m_axi_awlen   (axi.awlen),
      .m_axi_awsize  (axi.awsize),
      .m_axi_awburst (axi.awburst),
      .m_axi_awlock  (axi.awlock),
      .m_axi_awcache (axi.awcache),
      .m_axi_awprot  (axi.awprot),
      .m_axi_awqos   (axi.awqos),
      .m_axi_awvalid (axi.awvalid),
      .m_axi_awready (axi.awready),
      .m_axi_wdata   (axi.wdata),
      .m_axi_wstrb   (axi.wstrb),
      .m_axi_wlast   (axi.wlast),
      .m_axi_wvalid  (axi.wvalid),
      .m_axi_wready  (axi.wready),
      .m_axi_bid     (axi.bid),
      .m_axi_bresp   (axi.bresp),
      .m_axi_bvalid  (axi.bvalid),
      .m_axi_bready  (axi.bready),
      .m_axi_arid    (axi.arid),
      .m_axi_araddr  (axi.araddr),
      .m_axi_arlen   (axi.arlen),
      .m_axi_arsize  (axi.arsize),
      .m_axi_arburst (axi.arburst),
      .m_axi_arlock  (axi.arlock),
      .m_axi_arcache (axi.arcache),
      .m_axi_arprot  (axi.arprot),
      .m_axi_arqos   (axi.arqos),
      .m_axi_arvalid (axi.arvalid),
      .m_axi_arready (axi.arready),
      .m_axi_rid     (axi.rid),
      .m_axi_rdata   (axi.rdata),
      .m_axi_rresp   (axi.rresp),
      .m_axi_rlast   (axi.rlast),
      .m_axi_rvalid  (axi.rvalid),
      .m_axi_rready  (axi.rready),
      .llr_req_valid (stream.llr_req_valid),
      .llr_req_ready (stream.llr_req_ready),
      .llr_req_id    (stream.llr_req_id),
      .llr_req_check (stream.llr_req_check),
      .llr_req_queue (stream.llr_req_queue),
      .llr_req_tag   (stream.llr_req_tag),
      .s_llr_tdata   (stream.llr_tdata),
      .s_llr_tkeep   (stream.llr_tkeep),
      .s_llr_tlast   (stream.llr_tlast),
      .s_llr_tuser   (stream.llr_tuser),
      .s_llr_tvalid  (stream.llr_tvalid),
      .s_llr_tready  (stream.llr_tready),
      .bit_req_valid (stream.bit_req_valid),
      .bit_req_ready (stream.bit_req_ready),
      .bit_req_id    (stream.bit_req_id),
      .bit_req_check (stream.bit_req_check),
      .bit_req_queue (stream.bit_req_queue),
      .bit_req_tag   (stream.bit_req_tag),
      .s_bit_tdata   (stream.bit_tdata),
      .s_bit_tlast   (stream.bit_tlast),
      .s_bit_tuser   (stream.bit_tuser),
      .s_bit_tvalid  (stream.bit_tvalid),
      .s_bit_tready  (stream.bit_tready),
      .m_cod_tdata   (stream.cod_tdata),
      .m_cod_tlast   (stream.cod_tlast),
      .m_cod_tuser   (stream.cod_tuser),
      .m_cod_tvalid  (stream.cod_tvalid),
      .m_cod_tready  (stream.cod_tready),
      .irq           (stream.irq)
  );

  `include "alf_tb_classes.svh"

  // Run the selected test
  initial begin
    alf_env env;
    // Drive a real falling edge so that asynchronous resets act before the first clock edge
    ctl.rst_n = 1'b1;
    #0.2 ctl.rst_n = 1'b0;
    env = new(ctl, axil, axi, stream, CFG);
    env.run();
    $finish;
  end

  // Port checks
  logic ports_quiet;
  assign ports_quiet = !(axil.awready || axil.wready || axil.bvalid || axil.arready || axil.rvalid ||
                         axi.awvalid || axi.wvalid || axi.bready || axi.arvalid || axi.rready ||
                         stream.llr_req_valid || stream.llr_tready || stream.bit_req_valid ||
                         stream.bit_tready || stream.cod_tvalid);

  // Fold every output that reset must define into one signature per run. Runs from other
  // random initial states must end on the same value, or an output depends on a flop that
  // reset leaves unset. Payloads count only while their valid is high.
  localparam logic [63:0] SIGNATURE_MULT = 64'h9E37_79B9_7F4A_7C15;

  typedef enum logic [3:0] {
    SIG_HANDSHAKE,
    SIG_AXIL_B,
    SIG_AXIL_R,
    SIG_AXI_AW,
    SIG_AXI_AR,
    SIG_AXI_W,
    SIG_LLR_REQ,
    SIG_BIT_REQ,
    SIG_COD,
    SIG_PORTS
  } signature_port_e;

  logic [63:0] port_signature;
  logic [63:0] port_step;
  logic [63:0] port_steps[SIG_PORTS];
  logic [63:0] port_signatures[SIG_PORTS];

  function automatic logic [63:0] fold_port(input logic [1023:0] value, input logic valid,
                                            input int rotate);
    logic [63:0] folded;
    folded = '0;
    for (int i = 0; i < 16; i++) folded ^= value[64*i+:64];
    if (!valid) folded = '0;
    return (folded << rotate) | (folded >> (64 - rotate));
  endfunction

  always_comb begin
    port_steps[SIG_HANDSHAKE] = fold_port(
      1024'({
        axil.awready,
        axil.wready,
        axil.bvalid,
        axil.arready,
        axil.rvalid,
        axi.awvalid,
        axi.wvalid,
        axi.bready,
        axi.arvalid,
        axi.rready,
        stream.llr_req_valid,
        stream.llr_tready,
        stream.bit_req_valid,
        stream.bit_tready,
        stream.cod_tvalid,
        stream.irq
      }),
      1'b1,
      0
    );
    port_steps[SIG_AXIL_B] = fold_port(1024'(axil.bresp), axil.bvalid, 3);
    port_steps[SIG_AXIL_R] = fold_port(1024'({axil.rresp, axil.rdata}), axil.rvalid, 7);
    port_steps[SIG_AXI_AW] = fold_port(
      1024'({
        axi.awid,
        axi.awaddr,
        axi.awlen,
        axi.awsize,
        axi.awburst,
        axi.awlock,
        axi.awcache,
        axi.awprot,
        axi.awqos
      }),
      axi.awvalid,
      11
    );
    port_steps[SIG_AXI_AR] = fold_port(
      1024'({
        axi.arid,
        axi.araddr,
        axi.arlen,
        axi.arsize,
        axi.arburst,
        axi.arlock,
        axi.arcache,
        axi.arprot,
        axi.arqos
      }),
      axi.arvalid,
      13
    );
    port_steps[SIG_AXI_W] = fold_port(1024'({axi.wlast, axi.wstrb, axi.wdata}), axi.wvalid, 17);
    port_steps[SIG_LLR_REQ] = fold_port(
      1024'({
        stream.llr_req_id, stream.llr_req_check, stream.llr_req_queue, stream.llr_req_tag
      }),
      stream.llr_req_valid,
      19
    );
    port_steps[SIG_BIT_REQ] = fold_port(
      1024'({
        stream.bit_req_id, stream.bit_req_check, stream.bit_req_queue, stream.bit_req_tag
      }),
      stream.bit_req_valid,
      23
    );
    port_steps[SIG_COD] = fold_port(1024'({stream.cod_tlast, stream.cod_tuser, stream.cod_tdata}),
                                    stream.cod_tvalid, 29);
    port_step = '0;
    for (int p = 0; p < SIG_PORTS; p++) port_step ^= port_steps[p];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_signature <= '0;
      for (int p = 0; p < SIG_PORTS; p++) port_signatures[p] <= '0;
    end else begin
      port_signature <= (port_signature ^ port_step) * SIGNATURE_MULT;
      for (int p = 0; p < SIG_PORTS; p++)
      port_signatures[p] <= (port_signatures[p] ^ port_steps[p]) * SIGNATURE_MULT;
    end
  end

  final begin
    signature_port_e port;
    $display("port signature %016h", port_signature);
    for (int p = 0; p < SIG_PORTS; p++) begin
      port = signature_port_e'(p);
      $display("port signature of %s %016h", port.name(), port_signatures[p]);
    end
  end

  // Write the outputs of every cycle out of reset with +port_trace=FILE, payloads only while
  // their valid is high. Two traces from different initial states diff to the first cycle and
  // field in which an output depends on state that reset leaves unset.
  int port_trace_fd;
  string port_trace_file;

  initial begin
    port_trace_fd = 0;
    if ($value$plusargs("port_trace=%s", port_trace_file)) begin
      port_trace_fd = $fopen(port_trace_file, "w");
      if (port_trace_fd == 0) $fatal(1, "cannot open port trace %s", port_trace_file);
    end
  end

  always @(posedge clk) begin
    if (port_trace_fd != 0 && rst_n) begin
      $fwrite(port_trace_fd, "%0d handshake %b\n", alf_tb_pkg::now_cycle, {
              axil.awready, axil.wready, axil.bvalid, axil.arready, axil.rvalid, axi.awvalid,
              axi.wvalid, axi.bready, axi.arvalid, axi.rready, stream.llr_req_valid,
              stream.llr_tready, stream.bit_req_valid, stream.bit_tready, stream.cod_tvalid,
              stream.irq});
      if (axil.bvalid)
        $fwrite(port_trace_fd, "%0d axil_b resp %h\n", alf_tb_pkg::now_cycle, axil.bresp);
      if (axil.rvalid)
        $fwrite(
            port_trace_fd,
            "%0d axil_r resp %h data %h\n",
            alf_tb_pkg::now_cycle,
            axil.rresp,
            axil.rdata
        );
      if (axi.awvalid)
        $fwrite(
            port_trace_fd,
            "%0d axi_aw id %h addr %h len %h size %h burst %h lock %h cache %h prot %h qos %h\n",
            alf_tb_pkg::now_cycle,
            axi.awid,
            axi.awaddr,
            axi.awlen,
            axi.awsize,
            axi.awburst,
            axi.awlock,
            axi.awcache,
            axi.awprot,
            axi.awqos
        );
      if (axi.arvalid)
        $fwrite(
            port_trace_fd,
            "%0d axi_ar id %h addr %h len %h size %h burst %h lock %h cache %h prot %h qos %h\n",
            alf_tb_pkg::now_cycle,
            axi.arid,
            axi.araddr,
            axi.arlen,
            axi.arsize,
            axi.arburst,
            axi.arlock,
            axi.arcache,
            axi.arprot,
            axi.arqos
        );
      if (axi.wvalid)
        $fwrite(
            port_trace_fd,
            "%0d axi_w last %b strb %h data %h\n",
            alf_tb_pkg::now_cycle,
            axi.wlast,
            axi.wstrb,
            axi.wdata
        );
      if (stream.llr_req_valid)
        $fwrite(
            port_trace_fd,
            "%0d llr_req id %h check %h queue %h tag %h\n",
            alf_tb_pkg::now_cycle,
            stream.llr_req_id,
            stream.llr_req_check,
            stream.llr_req_queue,
            stream.llr_req_tag
        );
      if (stream.bit_req_valid)
        $fwrite(
            port_trace_fd,
            "%0d bit_req id %h check %h queue %h tag %h\n",
            alf_tb_pkg::now_cycle,
            stream.bit_req_id,
            stream.bit_req_check,
            stream.bit_req_queue,
            stream.bit_req_tag
        );
      if (stream.cod_tvalid)
        $fwrite(
            port_trace_fd,
            "%0d cod last %b user %h data %h\n",
            alf_tb_pkg::now_cycle,
            stream.cod_tlast,
            stream.cod_tuser,
            stream.cod_tdata
        );
    end
  end

  final if (port_trace_fd != 0) $fclose(port_trace_fd);

  // Skip the first clock edge in reset. A flop whose random initial value already equals its
  // reset value sees no reset edge in simulation, so the units behind the reset synchronizer
  // take their reset values only at that clock edge, which the level-sensitive silicon never shows.
  logic reset_clocked;
  initial reset_clocked = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_clocked <= 1'b1;
  end

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge clk) reset_clocked &&
                   (!rst_n || 32'(edges_since_reset) < RESET_QUIET_EDGES) |-> ports_quiet)
  else
    alf_tb_pkg::alf_log::fail_now($sformatf(
                                  "a valid or ready output is high in reset (axil aw %b w %b b %b ar %b r %b, axi aw %b w %b b %b ar %b r %b, llr req %b tready %b, bit req %b tready %b, cod %b)",
                                  axil.awready,
                                  axil.wready,
                                  axil.bvalid,
                                  axil.arready,
                                  axil.rvalid,
                                  axi.awvalid,
                                  axi.wvalid,
                                  axi.bready,
                                  axi.arvalid,
                                  axi.rready,
                                  stream.llr_req_valid,
                                  stream.llr_tready,
                                  stream.bit_req_valid,
                                  stream.bit_tready,
                                  stream.cod_tvalid
                                  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi.awvalid && !axi.awready |=> axi.awvalid && $stable(
      axi.awaddr
  ) && $stable(
      axi.awlen
  ) && $stable(
      axi.awid
  ))
  else alf_tb_pkg::alf_log::fail_now("AW changed before it was accepted");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi.wvalid && !axi.wready |=> axi.wvalid && $stable(
      axi.wdata
  ) && $stable(
      axi.wstrb
  ) && $stable(
      axi.wlast
  ))
  else alf_tb_pkg::alf_log::fail_now("W changed before it was accepted");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi.arvalid && !axi.arready |=> axi.arvalid && $stable(
      axi.araddr
  ) && $stable(
      axi.arlen
  ) && $stable(
      axi.arid
  ))
  else alf_tb_pkg::alf_log::fail_now("AR changed before it was accepted");

  a_llr_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stream.llr_req_valid && !stream.llr_req_ready |=> stream.llr_req_valid &&
                   $stable(
      stream.llr_req_id
  ) && $stable(
      stream.llr_req_check
  ) && $stable(
      stream.llr_req_tag
  ))
  else alf_tb_pkg::alf_log::fail_now("LLR request changed before it was accepted");

  a_axil_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axil.bvalid && !axil.bready |=> axil.bvalid && $stable(
      axil.bresp
  ))
  else alf_tb_pkg::alf_log::fail_now("register write response dropped");

  a_axil_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axil.rvalid && !axil.rready |=> axil.rvalid && $stable(
      axil.rdata
  ))
  else alf_tb_pkg::alf_log::fail_now("register read data dropped");

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi.awvalid |-> axi.awsize == 3'd6 && axi.awburst == 2'b01 && !axi.awlock &&
                   axi.awcache == 4'b0011 && axi.awprot == 3'b000 && axi.awqos == 4'd0)
  else alf_tb_pkg::alf_log::fail_now("AW attributes differ from the fixed values");

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi.arvalid |-> axi.arsize == 3'd6 && axi.arburst == 2'b01)
  else alf_tb_pkg::alf_log::fail_now("AR size or burst type differs from the fixed values");

  a_burst_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (axi.awvalid |-> 32'(axi.awaddr[11:0]) + 64 * (32'(axi.awlen) + 1) <= 4096) and
                   (axi.arvalid |-> 32'(axi.araddr[11:0]) + 64 * (32'(axi.arlen) + 1) <= 4096))
  else alf_tb_pkg::alf_log::fail_now("burst crosses a 4 KB boundary");

  a_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (axi.awvalid |-> axi.awlen < 8'd16) and (axi.arvalid |-> axi.arlen < 8'd16))
  else alf_tb_pkg::alf_log::fail_now("burst longer than 16 beats");

  a_bit_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stream.bit_req_valid && !stream.bit_req_ready |=> stream.bit_req_valid &&
                   $stable(
      stream.bit_req_id
  ) && $stable(
      stream.bit_req_check
  ) && $stable(
      stream.bit_req_tag
  ))
  else alf_tb_pkg::alf_log::fail_now("bit request changed before it was accepted");

  a_req_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (reset_clocked && !stream.llr_req_valid |-> stream.llr_req_check == '0 &&
                    stream.llr_req_queue == '0 && stream.llr_req_tag == '0) and
                   (reset_clocked && !stream.bit_req_valid |-> stream.bit_req_check == '0 &&
                    stream.bit_req_queue == '0 && stream.bit_req_tag == '0))
  else
    alf_tb_pkg::alf_log::fail_now($sformatf(
                                  "request payload not zero while its valid is low (LLR check 0x%04h queue %0d tag 0x%08h, bit check 0x%04h queue %0d tag 0x%08h)",
                                  stream.llr_req_check,
                                  stream.llr_req_queue,
                                  stream.llr_req_tag,
                                  stream.bit_req_check,
                                  stream.bit_req_queue,
                                  stream.bit_req_tag
                                  ));

  a_cod_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stream.cod_tvalid && !stream.cod_tready |=> stream.cod_tvalid && $stable(
      stream.cod_tdata
  ) && $stable(
      stream.cod_tuser
  ) && $stable(
      stream.cod_tlast
  ))
  else alf_tb_pkg::alf_log::fail_now("coded beat changed before it was accepted");
`endif

endmodule
