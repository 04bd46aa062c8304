// Allegheny-FEC top level

module alf_top
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP
) (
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

  localparam int NUM_ENGINES = int'(CFG.num_engines);
  localparam int NUM_LANES = int'(CFG.num_lanes);
  localparam int ROW_W = $clog2(CFG.k_max / (2 * CFG.num_lanes));
  localparam int NUM_REP = NUM_ENGINES + 3;
  localparam int NUM_RD = 2;
  localparam int NUM_WR = NUM_ENGINES + 2;

  logic rst_n_sync;

  // Reset release
  alf_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // Unit reset stages
  logic host_regs_rst_n;
  logic sched_rst_n;
  logic harq_rst_n;
  logic axi_master_rst_n;
  logic rate_rec_rst_n;
  logic chan_loader_rst_n;
  logic encoder_rst_n;
  logic [NUM_ENGINES-1:0] engine_rst_n;
  logic [NUM_ENGINES-1:0] out_packer_rst_n;

  alf_reset_stage u_host_regs_reset (
      .clk      (clk),
      .rst_n_in (rst_n_sync),
      .rst_n_out(host_regs_rst_n)
  );

  alf_reset_stage u_sched_reset (
      .clk      (clk),
      .rst_n_in (rst_n_sync),
      .rst_n_out(sched_rst_n)
  );

  alf_reset_stage u_harq_reset (
      .clk      (clk),
      .rst_n_in (rst_n_sync),
      .rst_n_out(harq_rst_n)
  );

  alf_reset_stage u_axi_master_reset (
      .clk      (clk),
      .rst_n_in (rst_n_sync),
      .rst_n_out(axi_master_rst_n)
  );

  alf_reset_stage u_rate_rec_reset (
      .clk      (clk),
      .rst_n_in (rst_n_sync),
      .rst_n_out(rate_rec_rst_n)
  );

  alf_reset_stage u_chan_loader_reset (
      .clk      (clk),
      .rst_n_in (rst_n_sync),
      .rst_n_out(chan_loader_rst_n)
  );

  alf_reset_stage u_encoder_reset (
      .clk      (clk),
      .rst_n_in (rst_n_sync),
      .rst_n_out(encoder_rst_n)
  );

  alf_queue_cfg_t                 qcfg         [NUM_QUEUES];
  alf_queue_sts_t                 qsts         [NUM_QUEUES];
  alf_pset_t                      psets        [ NUM_PSETS];
  logic           [         15:0] lead_time;
  logic           [         23:0] input_timeout;
  logic           [          7:0] epoch;
  logic                           cpl_event_valid;
  alf_cpl_event_t                 cpl_event;
  logic                           drop_event;

  // Memory clients
  logic         [NUM_RD-1:0] rd_req_valid;
  logic         [NUM_RD-1:0] rd_req_ready;
  alf_mem_req_t              rd_req       [NUM_RD];
  logic         [NUM_RD-1:0] rd_rsp_valid;
  logic         [NUM_RD-1:0] rd_rsp_ready;
  alf_mem_rd_rsp_t           rd_rsp       [NUM_RD];
  logic         [NUM_WR-1:0] wr_req_valid;
  logic         [NUM_WR-1:0] wr_req_ready;
  alf_mem_req_t              wr_req       [NUM_WR];
  logic         [NUM_WR-1:0] wr_dat_valid;
  logic         [NUM_WR-1:0] wr_dat_ready;
  alf_mem_wr_dat_t           wr_dat       [NUM_WR];
  logic         [NUM_WR-1:0] wr_rsp_valid;
  logic         [NUM_WR-1:0] wr_rsp_ready;
  alf_mem_wr_rsp_t           wr_rsp       [NUM_WR];

  // Jobs and reports
  logic                       job_valid;
  logic                       job_ready;
  alf_job_t                   job;
  logic                       enc_job_valid;
  logic                       enc_job_ready;
  alf_job_t                   enc_job;
  logic                       enc_drop_event;
  logic         [NUM_REP-1:0] rep_valid;
  logic         [NUM_REP-1:0] rep_ready;
  alf_report_t                rep          [NUM_REP];
  logic                       grp_valid;
  logic                       grp_ready;
  alf_grp_t                   grp;
  logic                       rr_job_valid;
  logic                       rr_job_ready;
  alf_job_t                   rr_job;
  logic                       rr_grp_valid;
  logic                       rr_grp_ready;
  alf_grp_t                   rr_grp;
  alf_in_req_t                llr_req;
  alf_in_req_t                bit_req;

  // Engine side
  logic [NUM_ENGINES-1:0]                    store_valid;
  logic [NUM_ENGINES-1:0]                    store_ready;
  logic [NUM_ENGINES-1:0]                    store_err;
  logic [NUM_ENGINES-1:0]                    ld_valid;
  logic [NUM_ENGINES-1:0]                    ld_ready;
  logic                                      ld_sop;
  logic                                      ld_eop;
  logic [ROW_W-1:0]                          ld_row;
  logic [NUM_LANES*STEP_W-1:0]               ld_data;
  alf_job_t                                  ld_job;
  logic [NUM_ENGINES-1:0]                    eng_start;
  logic [NUM_ENGINES-1:0]                    eng_done;
  logic [NUM_ENGINES-1:0][TIME_W+3:0]        eng_remaining;
  logic [NUM_ENGINES-1:0]                    res_valid;
  logic [NUM_ENGINES-1:0]                    res_ready;
  alf_dec_res_t                              res          [NUM_ENGINES];
  logic [NUM_ENGINES-1:0]                    hd_valid;
  logic [NUM_ENGINES-1:0]                    hd_ready;
  alf_hd_beat_t                              hd           [NUM_ENGINES];

  // Registers
  alf_host_regs #(
      .CFG(CFG)
  ) u_host_regs (
      .clk            (clk),
      .rst_n          (host_regs_rst_n),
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
      .llr_drop_event (drop_event),
      .bit_drop_event (enc_drop_event),
      .irq            (irq)
  );

  // Scheduler and checker
  alf_sched #(
      .CFG(CFG),
      .NUM_REP(NUM_REP)
  ) u_sched (
      .clk            (clk),
      .rst_n          (sched_rst_n),
      .qcfg           (qcfg),
      .qsts           (qsts),
      .psets          (psets),
      .lead_time      (lead_time),
      .cpl_event_valid(cpl_event_valid),
      .cpl_event      (cpl_event),
      .rd_req_valid   (rd_req_valid[0]),
      .rd_req_ready   (rd_req_ready[0]),
      .rd_req         (rd_req[0]),
      .rd_rsp_valid   (rd_rsp_valid[0]),
      .rd_rsp_ready   (rd_rsp_ready[0]),
      .rd_rsp         (rd_rsp[0]),
      .wr_req_valid   (wr_req_valid[0]),
      .wr_req_ready   (wr_req_ready[0]),
      .wr_req         (wr_req[0]),
      .wr_dat_valid   (wr_dat_valid[0]),
      .wr_dat_ready   (wr_dat_ready[0]),
      .wr_dat         (wr_dat[0]),
      .wr_rsp_valid   (wr_rsp_valid[0]),
      .wr_rsp_ready   (wr_rsp_ready[0]),
      .wr_rsp         (wr_rsp[0]),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .enc_job_valid  (enc_job_valid),
      .enc_job_ready  (enc_job_ready),
      .enc_job        (enc_job),
      .rep_valid      (rep_valid),
      .rep_ready      (rep_ready),
      .rep            (rep),
      .eng_start      (eng_start),
      .eng_done       (eng_done),
      .eng_remaining  (eng_remaining)
  );

  // HARQ combiner on the job and group paths
  alf_harq #(
      .CFG(CFG)
  ) u_harq (
      .clk          (clk),
      .rst_n        (harq_rst_n),
      .in_job_valid (job_valid),
      .in_job_ready (job_ready),
      .in_job       (job),
      .out_job_valid(rr_job_valid),
      .out_job_ready(rr_job_ready),
      .out_job      (rr_job),
      .in_grp_valid (rr_grp_valid),
      .in_grp_ready (rr_grp_ready),
      .in_grp       (rr_grp),
      .out_grp_valid(grp_valid),
      .out_grp_ready(grp_ready),
      .out_grp      (grp),
      .rd_req_valid (rd_req_valid[1]),
      .rd_req_ready (rd_req_ready[1]),
      .rd_req       (rd_req[1]),
      .rd_rsp_valid (rd_rsp_valid[1]),
      .rd_rsp_ready (rd_rsp_ready[1]),
      .rd_rsp       (rd_rsp[1]),
      .wr_req_valid (wr_req_valid[NUM_WR-1]),
      .wr_req_ready (wr_req_ready[NUM_WR-1]),
      .wr_req       (wr_req[NUM_WR-1]),
      .wr_dat_valid (wr_dat_valid[NUM_WR-1]),
      .wr_dat_ready (wr_dat_ready[NUM_WR-1]),
      .wr_dat       (wr_dat[NUM_WR-1]),
      .wr_rsp_valid (wr_rsp_valid[NUM_WR-1]),
      .wr_rsp_ready (wr_rsp_ready[NUM_WR-1]),
      .wr_rsp       (wr_rsp[NUM_WR-1]),
      .rep_valid    (rep_valid[NUM_ENGINES+1]),
      .rep_ready    (rep_ready[NUM_ENGINES+1]),
      .rep          (rep[NUM_ENGINES+1]),
      .store_valid  (store_valid),
      .store_ready  (store_ready),
      .store_err    (store_err)
  );

  // Memory port
  alf_axi_master #(
      .NUM_RD(NUM_RD),
      .NUM_WR(NUM_WR),
      .RD_IDS({4'd8, 4'd0}),
      .WR_IDS(wr_ids())
  ) u_axi_master (
      .clk          (clk),
      .rst_n        (axi_master_rst_n),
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

  function automatic logic [NUM_WR-1:0][AXI_ID_W-1:0] wr_ids();
    logic [NUM_WR-1:0][AXI_ID_W-1:0] ids;
    ids[0] = AXI_ID_W'(1);
    for (int e = 0; e < NUM_ENGINES; e++) ids[1+e] = AXI_ID_W'(2 + e);
    ids[NUM_WR-1] = AXI_ID_W'(9);
    return ids;
  endfunction

  // Rate recovery
  alf_rate_rec #(
      .CFG(CFG)
  ) u_rate_rec (
      .clk          (clk),
      .rst_n        (rate_rec_rst_n),
      .job_valid    (rr_job_valid),
      .job_ready    (rr_job_ready),
      .job          (rr_job),
      .epoch        (epoch),
      .input_timeout(input_timeout),
      .req_valid    (llr_req_valid),
      .req_ready    (llr_req_ready),
      .req          (llr_req),
      .s_tdata      (s_llr_tdata),
      .s_tkeep      (s_llr_tkeep),
      .s_tlast      (s_llr_tlast),
      .s_tuser      (s_llr_tuser),
      .s_tvalid     (s_llr_tvalid),
      .s_tready     (s_llr_tready),
      .grp_valid    (rr_grp_valid),
      .grp_ready    (rr_grp_ready),
      .grp          (rr_grp),
      .rep_valid    (rep_valid[0]),
      .rep_ready    (rep_ready[0]),
      .rep          (rep[0]),
      .drop_event   (drop_event)
  );

  assign llr_req_id = llr_req.id;
  assign llr_req_check = llr_req.check;
  assign llr_req_queue = llr_req.qid;
  assign llr_req_tag = llr_req.tag;

  // Channel loader
  alf_chan_loader #(
      .CFG(CFG)
  ) u_chan_loader (
      .clk      (clk),
      .rst_n    (chan_loader_rst_n),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp      (grp),
      .ld_valid (ld_valid),
      .ld_ready (ld_ready),
      .ld_sop   (ld_sop),
      .ld_eop   (ld_eop),
      .ld_row   (ld_row),
      .ld_data  (ld_data),
      .ld_job   (ld_job)
  );

  // Decoder engines and their output packers
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    // Engine and packer reset stages
    alf_reset_stage u_engine_reset (
        .clk      (clk),
        .rst_n_in (rst_n_sync),
        .rst_n_out(engine_rst_n[e])
    );

    alf_reset_stage u_out_packer_reset (
        .clk      (clk),
        .rst_n_in (rst_n_sync),
        .rst_n_out(out_packer_rst_n[e])
    );

    alf_engine #(
        .CFG      (CFG),
        .ENGINE_ID(e)
    ) u_engine (
        .clk          (clk),
        .rst_n        (engine_rst_n[e]),
        .ld_valid     (ld_valid[e]),
        .ld_ready     (ld_ready[e]),
        .ld_sop       (ld_sop),
        .ld_eop       (ld_eop),
        .ld_row       (ld_row),
        .ld_data      (ld_data),
        .ld_job       (ld_job),
        .res_valid    (res_valid[e]),
        .res_ready    (res_ready[e]),
        .res          (res[e]),
        .hd_valid     (hd_valid[e]),
        .hd_ready     (hd_ready[e]),
        .hd           (hd[e]),
        .eng_start    (eng_start[e]),
        .eng_done     (eng_done[e]),
        .eng_remaining(eng_remaining[e])
    );

    alf_out_packer #(
        .CFG(CFG)
    ) u_out_packer (
        .clk         (clk),
        .rst_n       (out_packer_rst_n[e]),
        .res_valid   (res_valid[e]),
        .res_ready   (res_ready[e]),
        .res         (res[e]),
        .hd_valid    (hd_valid[e]),
        .hd_ready    (hd_ready[e]),
        .hd          (hd[e]),
        .wr_req_valid(wr_req_valid[1+e]),
        .wr_req_ready(wr_req_ready[1+e]),
        .wr_req      (wr_req[1+e]),
        .wr_dat_valid(wr_dat_valid[1+e]),
        .wr_dat_ready(wr_dat_ready[1+e]),
        .wr_dat      (wr_dat[1+e]),
        .wr_rsp_valid(wr_rsp_valid[1+e]),
        .wr_rsp_ready(wr_rsp_ready[1+e]),
        .wr_rsp      (wr_rsp[1+e]),
        .rep_valid   (rep_valid[1+e]),
        .rep_ready   (rep_ready[1+e]),
        .rep         (rep[1+e]),
        .store_valid (store_valid[e]),
        .store_ready (store_ready[e]),
        .store_err   (store_err[e])
    );
  end

  // Encoder
  alf_encoder #(
      .CFG  (CFG),
      .JOB_T(alf_job_t),
      .REQ_T(alf_in_req_t),
      .REP_T(alf_report_t)
  ) u_encoder (
      .clk          (clk),
      .rst_n        (encoder_rst_n),
      .job_valid    (enc_job_valid),
      .job_ready    (enc_job_ready),
      .job          (enc_job),
      .epoch        (epoch),
      .input_timeout(input_timeout),
      .req_valid    (bit_req_valid),
      .req_ready    (bit_req_ready),
      .req          (bit_req),
      .s_tdata      (s_bit_tdata),
      .s_tlast      (s_bit_tlast),
      .s_tuser      (s_bit_tuser),
      .s_tvalid     (s_bit_tvalid),
      .s_tready     (s_bit_tready),
      .m_tdata      (m_cod_tdata),
      .m_tlast      (m_cod_tlast),
      .m_tuser      (m_cod_tuser),
      .m_tvalid     (m_cod_tvalid),
      .m_tready     (m_cod_tready),
      .rep_valid    (rep_valid[NUM_ENGINES+2]),
      .rep_ready    (rep_ready[NUM_ENGINES+2]),
      .rep          (rep[NUM_ENGINES+2]),
      .drop_event   (enc_drop_event)
  );

  assign bit_req_id = bit_req.id;
  assign bit_req_check = bit_req.check;
  assign bit_req_queue = bit_req.qid;
  assign bit_req_tag = bit_req.tag;

`ifndef SYNTHESIS
  a_lanes_pow2 :
  assert property (@(posedge clk) (NUM_LANES & (NUM_LANES - 1)) == 0);
  a_radix4 :
  assert property (@(posedge clk) CFG.radix == 4);
  a_engines :
  assert property (@(posedge clk) NUM_ENGINES >= 1 && NUM_ENGINES <= 4);
  a_unit_resets_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   {host_regs_rst_n, harq_rst_n, axi_master_rst_n, rate_rec_rst_n,
                    chan_loader_rst_n, encoder_rst_n} == {6{sched_rst_n}} &&
                   engine_rst_n == {NUM_ENGINES{sched_rst_n}} &&
                   out_packer_rst_n == {NUM_ENGINES{sched_rst_n}});
`endif

endmodule
