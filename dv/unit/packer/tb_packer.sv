// Output packer unit testbench

module tb_packer;
  import alf_pkg::*;

  localparam alf_cfg_t CFG = ALF_CFG_SHIP;
  localparam int NUM_JOBS = 150;

  typedef struct {
    alf_dec_res_t  res;
    logic [7:0]    final_status;
    logic [8191:0] bits;
    logic          sum_err;
  } job_t;

  logic                             clk;
  logic                             rst_n;

  logic                             res_valid;
  logic                             res_ready;
  alf_dec_res_t                     res;
  logic                             hd_valid;
  logic                             hd_ready;
  alf_hd_beat_t                     hd;
  logic                             rep_valid;
  logic                             rep_ready;
  alf_report_t                      rep;
  logic                             store_valid;
  logic                             store_ready;
  logic                             store_err;
  logic            [           0:0] wr_req_valid;
  logic            [           0:0] wr_req_ready;
  alf_mem_req_t                     wr_req       [1];
  logic            [           0:0] wr_dat_valid;
  logic            [           0:0] wr_dat_ready;
  alf_mem_wr_dat_t                  wr_dat       [1];
  logic            [           0:0] wr_rsp_valid;
  logic            [           0:0] wr_rsp_ready;
  alf_mem_wr_rsp_t                  wr_rsp       [1];
  logic            [           0:0] rd_req_valid;
  logic            [           0:0] rd_req_ready;
  alf_mem_req_t                     rd_req       [1];
  logic            [           0:0] rd_rsp_valid;
  logic            [           0:0] rd_rsp_ready;
  alf_mem_rd_rsp_t                  rd_rsp       [1];

  logic            [  AXI_ID_W-1:0] awid;
  logic            [AXI_ADDR_W-1:0] awaddr;
  logic            [           7:0] awlen;
  logic            [           2:0] awsize;
  logic            [           1:0] awburst;
  logic                             awlock;
  logic            [           3:0] awcache;
  logic            [           2:0] awprot;
  logic            [           3:0] awqos;
  logic                             awvalid;
  logic                             awready;
  logic            [AXI_DATA_W-1:0] wdata;
  logic            [AXI_STRB_W-1:0] wstrb;
  logic                             wlast;
  logic                             wvalid;
  logic                             wready;
  logic            [  AXI_ID_W-1:0] bid;
  logic            [           1:0] bresp;
  logic                             bvalid;
  logic                             bready;
  logic            [  AXI_ID_W-1:0] arid;
  logic            [AXI_ADDR_W-1:0] araddr;
  logic            [           7:0] arlen;
  logic            [           2:0] arsize;
  logic            [           1:0] arburst;
  logic                             arlock;
  logic            [           3:0] arcache;
  logic            [           2:0] arprot;
  logic            [           3:0] arqos;
  logic                             arvalid;
  logic                             arready;
  logic            [  AXI_ID_W-1:0] rid;
  logic            [AXI_DATA_W-1:0] rdata;
  logic            [           1:0] rresp;
  logic                             rlast;
  logic                             rvalid;
  logic                             rready;

  int unsigned                      ready_pct;
  int unsigned                      latency_max;

  alf_out_packer #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .res_valid   (res_valid),
      .res_ready   (res_ready),
      .res         (res),
      .hd_valid    (hd_valid),
      .hd_ready    (hd_ready),
      .hd          (hd),
      .wr_req_valid(wr_req_valid[0]),
      .wr_req_ready(wr_req_ready[0]),
      .wr_req      (wr_req[0]),
      .wr_dat_valid(wr_dat_valid[0]),
      .wr_dat_ready(wr_dat_ready[0]),
      .wr_dat      (wr_dat[0]),
      .wr_rsp_valid(wr_rsp_valid[0]),
      .wr_rsp_ready(wr_rsp_ready[0]),
      .wr_rsp      (wr_rsp[0]),
      .rep_valid   (rep_valid),
      .rep_ready   (rep_ready),
      .rep         (rep),
      .store_valid (store_valid),
      .store_ready (store_ready),
      .store_err   (store_err)
  );

  assign rd_req_valid = 1'b0;
  assign rd_req[0] = '0;
  assign rd_rsp_ready = 1'b1;

  alf_axi_master #(
      .NUM_RD(1),
      .NUM_WR(1),
      .RD_IDS(4'd0),
      .WR_IDS(4'd2)
  ) u_master (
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
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awqos  (awqos),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock (arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arqos  (arqos),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready)
  );

  axi_mem_model u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .ready_pct  (ready_pct),
      .latency_max(latency_max),
      .w_after_aw (1'b0),
      .awid       (awid),
      .awaddr     (awaddr),
      .awlen      (awlen),
      .awsize     (awsize),
      .awburst    (awburst),
      .awlock     (awlock),
      .awcache    (awcache),
      .awprot     (awprot),
      .awqos      (awqos),
      .awvalid    (awvalid),
      .awready    (awready),
      .wdata      (wdata),
      .wstrb      (wstrb),
      .wlast      (wlast),
      .wvalid     (wvalid),
      .wready     (wready),
      .bid        (bid),
      .bresp      (bresp),
      .bvalid     (bvalid),
      .bready     (bready),
      .arid       (arid),
      .araddr     (araddr),
      .arlen      (arlen),
      .arsize     (arsize),
      .arburst    (arburst),
      .arlock     (arlock),
      .arcache    (arcache),
      .arprot     (arprot),
      .arqos      (arqos),
      .arvalid    (arvalid),
      .arready    (arready),
      .rid        (rid),
      .rdata      (rdata),
      .rresp      (rresp),
      .rlast      (rlast),
      .rvalid     (rvalid),
      .rready     (rready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Hold reset from time zero with no edge, as at power-on, so the first clock edge in reset
  // is the first event the flops see
  initial rst_n = 1'b0;

  int passed;
  int failed;
  job_t todo[$];
  job_t sent[$];
  int hd_index;
  logic res_sent;
  int reports;
  logic [AXI_ADDR_W-1:0] next_region;
  logic [AXI_ADDR_W-1:6] owned_lines[$];
  int engine_pct;
  int rep_pct;
  int store_pct;
  int store_share;
  // Share of duo-binary jobs, and the committed headers checked for each CODE
  int code_share;
  int commits_checked[2];
  int serial;
  logic outcomes[$];
  int open_in_region[int];
  int b_region[$];
  int overlapped;
  logic head_reported;

  function automatic logic chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic void fail(string msg);
    failed++;
    if (failed <= 30) $display("[%0t] FAIL: %s", $time, msg);
  endfunction

  // Build one random job and its output lines
  function automatic void add_job();
    job_t j;
    int   k;
    j.res = '0;
    k = 128 * (1 + $urandom % 64);
    if (chance(20)) k = 8192;
    if (chance(10)) k = 128;
    j.res.job.k = K_W'(k);
    // Reports may leave out of order, so every job in flight gets its own report key
    {j.res.job.qid, j.res.job.rob_idx, j.res.job.engine} = 8'(serial++);
    j.res.job.desc_index = 16'($urandom);
    j.res.job.tag = $urandom;
    j.res.job.clip_count = 16'($urandom);
    j.res.job.nonzero_count = 16'($urandom);
    j.res.job.max_iter = 5'($urandom);
    j.res.job.crc_poly = 24'($urandom);
    j.res.job.harq_src_addr = {$urandom, $urandom};
    j.res.job.harq_store = chance(store_share);
    j.sum_err = j.res.job.harq_store && chance(15);
    if (j.res.job.harq_store) outcomes.push_back(j.sum_err);
    j.res.job.harq_dst_addr = next_region + 64'h8000 + AXI_ADDR_W'(64 * ($urandom % 64));
    j.res.job.pset = PSET_W'($urandom);
    j.res.job.harq_count = HARQ_CNT_W'(1 + $urandom % 255);
    j.res.job.harq_fmt = 1'($urandom);
    j.res.job.code = CODE_W'(chance(code_share));
    j.res.iterations = 5'(1 + $urandom % 16);
    j.res.decoded = chance(80);
    j.res.status = j.res.decoded ? 8'($urandom % 3) : 8'(3 + $urandom % 10);
    j.final_status = 8'($urandom % 3);
    j.res.job.out_addr = next_region + AXI_ADDR_W'(64 * ($urandom % 64));
    if (chance(30)) j.res.job.out_addr = next_region + 64'hFC0;
    next_region += 64'h10000;
    for (int w = 0; w < 256; w++) j.bits[32*w+:32] = $urandom;
    if (j.res.decoded && !j.sum_err) begin
      for (int l = 0; l <= (k / 8 + 63) / 64; l++)
      owned_lines.push_back(j.res.job.out_addr[63:6] + 58'(l));
      if (j.res.job.harq_store) owned_lines.push_back(j.res.job.harq_dst_addr[63:6]);
    end
    todo.push_back(j);
  endfunction

  function automatic logic job_err(job_t j);
    logic err = 1'b0;
    int   lines = 1 + (int'(j.res.job.k) / 8 + 63) / 64;
    for (int l = 0; l < lines; l++) err |= u_mem.poisoned(j.res.job.out_addr + AXI_ADDR_W'(64 * l));
    return err;
  endfunction

  function automatic logic commit_err(job_t j);
    return j.res.job.harq_store && u_mem.poisoned(j.res.job.harq_dst_addr);
  endfunction

  // Check the destination HARQ header: committed after a clean output, untouched otherwise
  function automatic logic harq_ok(job_t j, logic committed);
    logic [AXI_DATA_W-1:0] line;
    alf_harq_hdr_t want;
    if (!j.res.job.harq_store) return 1'b1;
    line = u_mem.peek(j.res.job.harq_dst_addr);
    if (!committed) return line === u_mem.pattern(j.res.job.harq_dst_addr);
    want = '0;
    want.valid = 1'b1;
    want.k = 16'(j.res.job.k);
    want.pset = j.res.job.pset;
    want.count = j.res.job.harq_count;
    want.format = 2'(j.res.job.harq_fmt);
    want.code = j.res.job.code;
    if (line !== AXI_DATA_W'(want)) begin
      $display("HARQ header %h expected %h", line[127:0], AXI_DATA_W'(want));
      return 1'b0;
    end
    commits_checked[j.res.job.code]++;
    return 1'b1;
  endfunction

  // Every output write of a job has its response before its commit write is issued. Each job
  // owns one 64 KB region, which holds its output and its destination header.
  function automatic int region_of(logic [AXI_ADDR_W-1:0] addr);
    return int'((addr - 64'h0000_0040_0000_0000) >> 16);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      open_in_region.delete();
      b_region.delete();
    end else begin
      if (awvalid && awready) begin
        int region;
        region = region_of(awaddr);
        if (awaddr[15:0] >= 16'h8000) begin
          if (!open_in_region.exists(region) || open_in_region[region] == 0) passed++;
          else fail($sformatf("HARQ commit at %h issued with %0d output writes of its job open",
                              awaddr, open_in_region[region]));
        end
        open_in_region[region] = open_in_region.exists(region) ? open_in_region[region] + 1 : 1;
        b_region.push_back(region);
      end
      if (bvalid && bready && b_region.size() > 0) begin
        open_in_region[b_region[0]]--;
        void'(b_region.pop_front());
      end
    end
  end

  // A write request is offered only with its data beat, so the packer never holds the shared
  // write data channel while it gathers decisions
  always @(posedge clk) begin
    if (rst_n && wr_req_valid[0] && !wr_dat_valid[0])
      fail("write request offered before its data beat");
  end

  // Store outcomes, in the order of the storing jobs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid <= 1'b0;
    end else begin
      if (store_valid && store_ready) void'(outcomes.pop_front());
      if (store_valid && !store_ready) store_valid <= 1'b1;
      else if (outcomes.size() > 0 && chance(store_pct)) begin
        store_valid <= 1'b1;
        store_err   <= outcomes[0];
      end else store_valid <= 1'b0;
    end
  end

  // Count results taken while an earlier storing job still waits for its commit
  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      foreach (sent[i]) begin
        if (sent[i].res.job.harq_store && sent[i].res.decoded && !sent[i].sum_err) begin
          overlapped++;
          break;
        end
      end
    end
  end

  // Compare the output buffer of a finished job with the expected bytes
  function automatic logic output_ok(job_t j);
    int kbytes = int'(j.res.job.k) / 8;
    logic [AXI_ADDR_W-1:0] base = j.res.job.out_addr;
    logic [AXI_DATA_W-1:0] head_line = u_mem.peek(base);
    alf_cpl_t expect_header;
    expect_header = '0;
    expect_header.tag = j.res.job.tag;
    expect_header.status = j.final_status;
    expect_header.iterations = j.res.iterations;
    expect_header.qid = j.res.job.qid;
    expect_header.desc_index = j.res.job.desc_index;
    expect_header.clip_count = j.res.job.clip_count;
    expect_header.nonzero_count = j.res.job.nonzero_count;
    expect_header.k = 16'(j.res.job.k);
    if (head_line[127:0] !== expect_header || head_line[511:128] !== '0) begin
      $display("header %h expected %h", head_line[127:0], expect_header);
      return 1'b0;
    end
    for (int l = 0; l < (kbytes + 63) / 64; l++) begin
      logic [AXI_ADDR_W-1:0] addr = base + AXI_ADDR_W'(64 * (l + 1));
      logic [AXI_DATA_W-1:0] line = u_mem.peek(addr);
      logic [AXI_DATA_W-1:0] untouched = u_mem.pattern(addr);
      for (int b = 0; b < 64; b++) begin
        int byte_index = 64 * l + b;
        logic [7:0] want = (byte_index < kbytes) ? j.bits[8*byte_index+:8] : untouched[8*b+:8];
        if (line[8*b+:8] !== want) begin
          $display("byte %0d of %0d: %h expected %h", byte_index, kbytes, line[8*b+:8], want);
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Engine side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      hd_valid  <= 1'b0;
      hd_index = 0;
      res_sent = 1'b0;
      head_reported = 1'b0;
      rep_ready <= 1'b0;
    end else begin
      if (res_valid && res_ready) begin
        res_sent = 1'b1;
        res_valid <= 1'b0;
        if (!todo[0].res.decoded) begin
          sent.push_back(todo[0]);
          void'(todo.pop_front());
          res_sent = 1'b0;
        end
      end else if (!res_valid && !res_sent && todo.size() > 0 && chance(engine_pct)) begin
        res_valid <= 1'b1;
        res <= todo[0].res;
      end

      if (hd_valid && hd_ready) begin
        hd_index++;
        if (hd_index == int'(todo[0].res.job.k) / 64) begin
          if (!head_reported) sent.push_back(todo[0]);
          head_reported = 1'b0;
          void'(todo.pop_front());
          res_sent = 1'b0;
          hd_index = 0;
        end
      end
      if ((!hd_valid || hd_ready) && res_sent && todo.size() > 0 && todo[0].res.decoded &&
          hd_index < int'(todo[0].res.job.k) / 64 && chance(
              engine_pct
          )) begin
        automatic logic final_beat = (hd_index == int'(todo[0].res.job.k) / 64 - 1);
        hd_valid  <= 1'b1;
        hd.data   <= todo[0].bits[64*hd_index+:64];
        hd.last   <= final_beat;
        hd.status <= final_beat ? todo[0].final_status : 8'($urandom);
      end else if (!hd_valid || hd_ready) begin
        hd_valid <= 1'b0;
      end

      // Reports
      if (rep_valid && rep_ready) begin
        if (sent.size() == 0 && !(todo.size() > 0 && res_sent && todo[0].sum_err &&
                                  {todo[0].res.job.qid, todo[0].res.job.rob_idx,
                                   todo[0].res.job.engine} == {rep.qid, rep.rob_idx, rep.engine}))
        begin
          fail("report with no job");
        end else begin
          automatic int at = -1;
          automatic job_t j;
          automatic logic out_err;
          automatic logic err;
          automatic logic [7:0] want_status;
          automatic logic counts;
          foreach (sent[i]) begin
            if ({sent[i].res.job.qid, sent[i].res.job.rob_idx, sent[i].res.job.engine} ==
                {rep.qid, rep.rob_idx, rep.engine}) begin
              at = i;
              break;
            end
          end
          // A job whose sum writes failed reports while its decisions are still dropped
          if (at < 0 && todo.size() > 0 && res_sent &&
              {todo[0].res.job.qid, todo[0].res.job.rob_idx, todo[0].res.job.engine} ==
              {rep.qid, rep.rob_idx, rep.engine}) begin
            head_reported = 1'b1;
            sent.push_back(todo[0]);
            at = sent.size() - 1;
          end
          if (at < 0) at = 0;
          j = sent[at];
          out_err = j.res.decoded && !j.sum_err && job_err(j);
          err = j.sum_err || out_err || (j.res.decoded && commit_err(j));
          want_status = (!j.res.decoded && !j.sum_err) ? j.res.status :
              err ? 8'(ST_BUS_ERROR) : j.final_status;
          counts = j.res.decoded && !err;
          if (rep.qid !== j.res.job.qid || rep.rob_idx !== j.res.job.rob_idx ||
              rep.engine !== j.res.job.engine || rep.engine_valid !== 1'b0)
            fail($sformatf(
                 "report %0d names the wrong job: %0d %0d %0d %0d, expected %0d %0d %0d",
                 reports,
                 rep.qid,
                 rep.rob_idx,
                 rep.engine,
                 rep.engine_valid,
                 j.res.job.qid,
                 j.res.job.rob_idx,
                 j.res.job.engine
                 ));
          else if (rep.status !== want_status)
            fail($sformatf("report %0d status %0d, expected %0d", reports, rep.status, want_status
                 ));
          else if (rep.iterations !== (counts ? j.res.iterations : 5'd0) ||
                   rep.clip_count !== (counts ? j.res.job.clip_count : 16'd0) ||
                   rep.nonzero_count !== (counts ? j.res.job.nonzero_count : 16'd0))
            fail($sformatf("report %0d iterations or counts wrong", reports));
          else if ((!err || j.sum_err) && !harq_ok(j, j.res.decoded && !j.sum_err))
            fail($sformatf("report %0d: destination HARQ header at %h wrong", reports,
                           j.res.job.harq_dst_addr));
          else if (counts && !output_ok(j))
            fail($sformatf(
                 "report %0d: output buffer at %h for K %0d differs",
                 reports,
                 j.res.job.out_addr,
                 j.res.job.k
                 ));
          else passed++;
          if (j.sum_err && j.res.decoded &&
              u_mem.peek(j.res.job.out_addr) !== u_mem.pattern(j.res.job.out_addr))
            fail($sformatf("report %0d: output header written after a sum write error", reports));
          sent.delete(at);
          reports++;
        end
      end
      rep_ready <= chance(rep_pct);
    end
  end

  // Nothing is offered or taken during reset, judged from the first clock edge on
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  always @(negedge clk) begin
    if (clocked && !rst_n && (res_ready || hd_ready || wr_req_valid[0] || wr_dat_valid[0] || wr_rsp_ready[0] ||
                   rep_valid))
      fail("a valid or ready output of the packer is high during reset");
  end

  task automatic run_jobs(string name, int count);
    int waited = 0;
    int first = reports;
    for (int n = 0; n < count; n++) add_job();
    $display("[%0t] %s: %0d jobs", $time, name, count);
    while (reports - first < count && waited < 2000000) begin
      @(posedge clk);
      waited++;
    end
    if (reports - first == count) passed++;
    else fail($sformatf("%s: %0d of %0d reports", name, reports - first, count));
    $display("[%0t] %s done, %0d passed, %0d failed", $time, name, passed, failed);
  endtask

  initial begin
    int seed;
    int stray;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("Output packer test, seed %0d", seed);
    passed = 0;
    failed = 0;
    reports = 0;
    next_region = 64'h0000_0040_0000_0000;
    ready_pct = 100;
    latency_max = 0;
    engine_pct = 100;
    rep_pct = 100;
    store_pct = 100;
    store_share = 40;
    serial = 0;
    overlapped = 0;
    code_share = 50;
    commits_checked = '{0, 0};
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    run_jobs("full speed", NUM_JOBS / 3);
    ready_pct = 60;
    latency_max = 80;
    engine_pct = 70;
    rep_pct = 50;
    run_jobs("stalls", NUM_JOBS / 3);
    ready_pct = 90;
    latency_max = 300;
    engine_pct = 95;
    rep_pct = 90;
    run_jobs("slow memory", NUM_JOBS / 3);

    // Every job stores, and the next result is taken while the previous one waits to commit
    store_share = 100;
    ready_pct = 100;
    latency_max = 200;
    engine_pct = 100;
    rep_pct = 100;
    overlapped = 0;
    run_jobs("storing jobs back to back", 30);
    $display("%0d results taken while an earlier job waited for its commit", overlapped);
    if (overlapped > 0) passed++;
    else fail("no result was taken while an earlier job waited for its commit");
    store_pct = 50;
    run_jobs("late store outcomes", 20);
    store_pct = 100;
    store_share = 40;

    // Reset in mid-traffic, then a fresh batch from the first cycle after reset
    for (int n = 0; n < 3; n++) begin
      int first = reports;
      for (int j = 0; j < 10; j++) add_job();
      repeat (100 + $urandom % 2000) @(posedge clk);
      $display("[%0t] reset with %0d jobs open", $time, todo.size() + sent.size());
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      todo.delete();
      sent.delete();
      outcomes.delete();
      rst_n <= 1'b1;
      @(negedge clk);
      run_jobs($sformatf("after reset %0d", n), 10);
    end

    // Nothing written outside the output buffers
    stray = 0;
    foreach (u_mem.mem[key]) begin
      automatic logic found = 1'b0;
      foreach (owned_lines[i]) if (owned_lines[i] == 58'(key)) found = 1'b1;
      if (!found) stray++;
    end
    if (stray == 0) passed++;
    else fail($sformatf("%0d lines written outside the output buffers", stray));
    if (u_mem.protocol_errors == 0) passed++;
    else fail($sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    $display("committed HARQ headers checked: %0d binary, %0d duo-binary", commits_checked[0],
             commits_checked[1]);
    if (commits_checked[0] > 0 && commits_checked[1] > 0) passed++;
    else fail("committed headers of both codes were not all checked");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run after a fixed number of cycles; this is the test's verdict, not a wall-clock limit
  localparam int WATCHDOG_CYCLES = 120_000;
  int watchdog_count;
  initial begin
    for (watchdog_count = 0; watchdog_count < WATCHDOG_CYCLES; watchdog_count++) @(posedge clk);
    $display("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $display("0 passed, 1 failed");
    $finish;
  end

  // Report the run length against the watchdog
  final $display("run length: %0d cycles of %0d allowed", watchdog_count, WATCHDOG_CYCLES);

  // Stop at the first failed check on +stop_on_fail, which the mutant run passes
  initial begin
    if ($test$plusargs("stop_on_fail")) begin
      wait (failed != 0);
      $display("stopped at the first failed check");
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

endmodule
