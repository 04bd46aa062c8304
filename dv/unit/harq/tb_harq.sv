// HARQ combiner unit testbench

module tb_harq;
  import alf_pkg::*;

  // Reference model of the combiner
  import "DPI-C" function int tb_harq_model_combine(
    int k,
    int combine,
    input byte stored[],
    input byte fresh[],
    output byte sums[],
    output byte engine[]
  );
  import "DPI-C" function int tb_harq_model_check(
    input byte header[],
    int k,
    int pset,
    int code
  );
  import "DPI-C" function int tb_harq_model_count(
    int combine,
    int src_count
  );
  import "DPI-C" function void tb_harq_model_stored(
    input byte image[],
    int format,
    int k,
    output byte stored[]
  );
  import "DPI-C" function int tb_harq_model_job(
    int k,
    int pset,
    int code,
    int combine,
    int store,
    int dst_format,
    input byte src_image[],
    input byte fresh[],
    output byte engine[],
    output byte dst_image[]
  );
  import "DPI-C" function int tb_harq_model_dither(
    int v,
    int count
  );

  localparam alf_cfg_t CFG = ALF_CFG_SHIP;
  localparam int RD_LATENCY = 200;
  localparam int BIG_K = 8192;
  localparam int MAX_VALUES = 3 * BIG_K;
  localparam int MAX_IMAGE = 64 + MAX_VALUES;
  localparam int SWEEP_K = 1408;
  localparam int RATE_JOBS = 8;
  localparam logic [AXI_ID_W-1:0] RD_ID = 4'd8;
  localparam logic [AXI_ID_W-1:0] WR_ID = 4'd9;
  localparam int PHASE_TIMEOUT = 400000;

  typedef enum int {
    HDR_GOOD,
    HDR_INVALID,
    HDR_BAD_K,
    HDR_BAD_PSET,
    HDR_RD_ERR,
    HDR_WR_ERR,
    HDR_FORMAT_2,
    HDR_FORMAT_3,
    HDR_BAD_CODE
  } hdr_e;

  typedef enum int {
    RR_GOOD,
    RR_FAIL_MID,
    RR_FAIL_BEFORE
  } rr_e;

  class tb_job;
    int                        index;
    alf_job_t                  job;
    alf_job_t                  passed_job;
    hdr_e                      hdr;
    rr_e                       rr;
    int                        fail_after;
    int                        src_count;
    int                        src_code;
    logic     [AXI_DATA_W-1:0] src_hdr;
    bit                        rd_err;
    bit                        wr_err;
    bit                        src_fmt;
    bit                        dst_fmt;
    int                        src_lines;
    int                        dst_lines;
    byte                       src_image       [ MAX_IMAGE];
    byte                       model_dst       [ MAX_IMAGE];
    byte                       stored          [MAX_VALUES];
    byte                       fresh           [MAX_VALUES];
    byte                       model_sums      [MAX_VALUES];
    byte                       model_engine    [MAX_VALUES];
    int                        model_outside;
    int                        groups_out;
    bit                        hdr_fail;
    logic     [           7:0] hdr_status;
    bit                        good_end;
    bit                        report_bus;
    bit                        report_input;
    logic     [           7:0] rr_status;
    bit                        reported;
    bit                        src_overwritten;
    int                        sum_bursts;
    int                        sum_beats;
    int                        src_beats;
    bit                        outcome_due;
    int                        end_hold_cycles;
    longint                    hdr_read_cycle;
    longint                    hdr_write_cycle;
  endclass

  logic clk;
  logic rst_n;

  // Ports of the combiner
  logic in_job_valid;
  logic in_job_ready;
  alf_job_t in_job;
  logic out_job_valid;
  logic out_job_ready;
  alf_job_t out_job;
  logic in_grp_valid;
  logic in_grp_ready;
  alf_grp_t in_grp;
  logic out_grp_valid;
  logic out_grp_ready;
  alf_grp_t out_grp;
  logic rep_valid;
  logic rep_ready;
  alf_report_t rep;
  logic [CFG.num_engines-1:0] store_valid;
  logic [CFG.num_engines-1:0] store_ready;
  logic [CFG.num_engines-1:0] store_err;

  // Memory clients
  logic [0:0] rd_req_valid;
  logic [0:0] rd_req_ready;
  alf_mem_req_t rd_req[1];
  logic [0:0] rd_rsp_valid;
  logic [0:0] rd_rsp_ready;
  alf_mem_rd_rsp_t rd_rsp[1];
  logic [0:0] wr_req_valid;
  logic [0:0] wr_req_ready;
  alf_mem_req_t wr_req[1];
  logic [0:0] wr_dat_valid;
  logic [0:0] wr_dat_ready;
  alf_mem_wr_dat_t wr_dat[1];
  logic [0:0] wr_rsp_valid;
  logic [0:0] wr_rsp_ready;
  alf_mem_wr_rsp_t wr_rsp[1];

  // AXI port
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  int unsigned ready_pct;
  int unsigned latency_max;

  alf_harq #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_job_valid (in_job_valid),
      .in_job_ready (in_job_ready),
      .in_job       (in_job),
      .out_job_valid(out_job_valid),
      .out_job_ready(out_job_ready),
      .out_job      (out_job),
      .in_grp_valid (in_grp_valid),
      .in_grp_ready (in_grp_ready),
      .in_grp       (in_grp),
      .out_grp_valid(out_grp_valid),
      .out_grp_ready(out_grp_ready),
      .out_grp      (out_grp),
      .rd_req_valid (rd_req_valid[0]),
      .rd_req_ready (rd_req_ready[0]),
      .rd_req       (rd_req[0]),
      .rd_rsp_valid (rd_rsp_valid[0]),
      .rd_rsp_ready (rd_rsp_ready[0]),
      .rd_rsp       (rd_rsp[0]),
      .wr_req_valid (wr_req_valid[0]),
      .wr_req_ready (wr_req_ready[0]),
      .wr_req       (wr_req[0]),
      .wr_dat_valid (wr_dat_valid[0]),
      .wr_dat_ready (wr_dat_ready[0]),
      .wr_dat       (wr_dat[0]),
      .wr_rsp_valid (wr_rsp_valid[0]),
      .wr_rsp_ready (wr_rsp_ready[0]),
      .wr_rsp       (wr_rsp[0]),
      .rep_valid    (rep_valid),
      .rep_ready    (rep_ready),
      .rep          (rep),
      .store_valid  (store_valid),
      .store_ready  (store_ready),
      .store_err    (store_err)
  );

  alf_axi_master #(
      .NUM_RD(1),
      .NUM_WR(1),
      .RD_IDS(RD_ID),
      .WR_IDS(WR_ID)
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

  // Start with a reset edge, so the design leaves its random initial state
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // Test state
  int passed;
  int failed;
  int serial;
  longint cycles;
  logic [AXI_ADDR_W-1:0] next_region;
  tb_job all_jobs[$];
  tb_job to_send[$];
  tb_job expect_pass[$];
  tb_job rr_queue[$];
  tb_job loader_expect[$];
  tb_job reports_due[int];
  tb_job outcome_expect[CFG.num_engines][$];
  int store_pct;
  int rr_hold_group;
  int rr_hold_cycles;
  bit end_held;
  int early_outcomes;
  int room_waits;
  bit sum_burst_open;
  int sum_gaps;
  tb_job rr_cur;
  int rr_group;
  int rr_groups;
  int job_pct;
  int grp_pct;
  int load_pct;
  int rep_pct;
  int out_pct;
  int end_marks;
  longint good_end_cycles[$];
  longint src_beats_used;
  logic pass_watch;
  int pass_items;
  longint pass_first;
  longint pass_last;
  bit owned[longint unsigned];
  bit saturate_next;
  // CODE of the next job, and the source header CODE of the next HDR_BAD_CODE job (-1: any other)
  int code_next;
  int bad_code_next;
  bit sweep_next;
  bit poison_middle;
  bit sweep_seen[255][16];
  tb_job regions[int];
  int rd_open_of[int];
  int wr_open_of[int];
  typedef struct {
    int index;
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
  } burst_t;
  burst_t rd_bursts[$];
  int wr_burst_job[$];
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 64'h0000_0020_0000_0000;

  function automatic logic chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic void fail(string msg);
    failed++;
    if (failed <= 30) $display("[%0t] FAIL: %s", $time, msg);
  endfunction

  function automatic void check(logic ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endfunction

  // Arithmetic of the combiner, from the specification
  function automatic int sat(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int sum_of(tb_job t, int v);
    int stored;
    stored = t.job.harq_combine ? int'(t.stored[v]) : 0;
    return sat(stored + int'(t.fresh[v]), 127);
  endfunction

  function automatic int outside_count(tb_job t);
    int n;
    n = 0;
    for (int v = 0; v < 3 * int'(t.job.k); v++) begin
      int s;
      s = sum_of(t, v);
      if (s > 31 || s < -31) n++;
    end
    return n;
  endfunction

  function automatic int report_key(alf_job_t j);
    return {j.qid, j.rob_idx, j.engine};
  endfunction

  function automatic longint unsigned line_of(logic [AXI_ADDR_W-1:0] addr);
    return longint'(addr >> 6);
  endfunction

  // Source header with its reserved bits filled, as they are ignored on read
  function automatic logic [AXI_DATA_W-1:0] src_header(tb_job t);
    alf_harq_hdr_t hdr;
    hdr = '0;
    hdr.valid = (t.hdr != HDR_INVALID);
    hdr.k = 16'(t.job.k) ^ ((t.hdr == HDR_BAD_K) ? 16'h0080 : 16'h0);
    hdr.pset = t.job.pset ^ ((t.hdr == HDR_BAD_PSET) ? 4'h1 : 4'h0);
    hdr.count = 8'(t.src_count);
    hdr.code = CODE_W'(t.src_code);
    case (t.hdr)
      HDR_FORMAT_2: hdr.format = 2'd2;
      HDR_FORMAT_3: hdr.format = 2'd3;
      default: hdr.format = 2'(t.src_fmt);
    endcase
    hdr.reserved_hi = {$urandom, $urandom, $urandom};
    hdr.reserved_09 = 8'($urandom);
    hdr.reserved_06 = 12'($urandom);
    hdr.reserved_00 = 31'($urandom);
    return AXI_DATA_W'(hdr);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] src_line(tb_job t, int line);
    logic [AXI_DATA_W-1:0] data;
    for (int b = 0; b < 64; b++) data[8*b+:8] = t.src_image[64*line+b];
    return data;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] model_line(tb_job t, int line);
    logic [AXI_DATA_W-1:0] data;
    for (int b = 0; b < 64; b++) data[8*b+:8] = t.model_dst[64*line+b];
    return data;
  endfunction

  function automatic bit header_fails(hdr_e hdr);
    return hdr inside {HDR_INVALID, HDR_BAD_K, HDR_BAD_PSET, HDR_FORMAT_2, HDR_FORMAT_3,
                       HDR_BAD_CODE};
  endfunction

  // Build a job, its source buffer in memory and its expected outcome
  function automatic tb_job make_job(int k, bit combine, bit store, hdr_e hdr, rr_e rr, bit rd_err,
                                     bit wr_err);
    return make_job_fmt(k, combine, store, 1'b0, 1'b0, hdr, rr, rd_err, wr_err);
  endfunction

  function automatic tb_job make_job_fmt(int k, bit combine, bit store, bit src_fmt, bit dst_fmt,
                                         hdr_e hdr, rr_e rr, bit rd_err, bit wr_err);
    tb_job t;
    t = new();
    t.index = serial++;
    t.hdr_read_cycle = -1;
    t.hdr_write_cycle = -1;
    t.job = '0;
    t.job.k = K_W'(k);
    t.job.qid = QUEUE_W'(t.index >> 6);
    t.job.rob_idx = ROB_W'(t.index >> 2);
    t.job.engine = 2'(t.index);
    t.job.tag = $urandom;
    t.job.pset = PSET_W'($urandom);
    t.job.code = CODE_W'(code_next);
    t.job.desc_index = 16'(t.index);
    t.job.llr_scale = 8'($urandom);
    t.job.out_addr = {$urandom, $urandom};
    t.job.harq_combine = combine;
    t.job.harq_store = store;
    // The scheduler clears HARQ_FMT of a job that does not store
    t.job.harq_fmt = store && dst_fmt;
    t.job.harq_count = 8'($urandom);
    t.job.clip_count = chance(10) ? 16'(65535 - $urandom_range(0, 40)) :
        16'($urandom_range(0, 3000));
    t.job.nonzero_count = 16'($urandom);
    t.job.harq_src_addr = next_region + AXI_ADDR_W'(64 * ($urandom % 64));
    t.job.harq_dst_addr = next_region + 64'h8000 + AXI_ADDR_W'(64 * ($urandom % 64));
    next_region += 64'h10000;
    t.hdr = hdr;
    t.rr = rr;
    t.fail_after = $urandom_range(0, k / 64 - 1);
    t.src_count = chance(10) ? 255 : $urandom_range(1, 254);
    t.src_code = code_next;
    if (hdr == HDR_BAD_CODE) begin
      t.src_code = bad_code_next;
      while (t.src_code < 0 || t.src_code == code_next) t.src_code = $urandom_range(0, 3);
    end
    t.rd_err = rd_err && combine;
    t.wr_err = wr_err && store;
    t.src_fmt = src_fmt;
    t.dst_fmt = store && dst_fmt;
    t.src_lines = 3 * k / (t.src_fmt ? 128 : 64);
    t.dst_lines = 3 * k / (t.dst_fmt ? 128 : 64);

    // Source image: the header, then bytes or codes
    t.src_hdr = src_header(t);
    for (int b = 0; b < 64; b++) t.src_image[b] = byte'(t.src_hdr[8*b+:8]);
    for (int v = 0; v < 3 * k; v++) begin
      byte value;
      case ($urandom % 4)
        0: value = byte'($urandom_range(96, 127));
        1: value = byte'(-$urandom_range(96, 127));
        default: value = byte'($urandom_range(0, 254) - 127);
      endcase
      t.fresh[v] = chance(15) ? 8'sd0 : byte'($urandom_range(0, 62) - 31);
      if (saturate_next) begin
        value = byte'(((v % 2) == 0) ? 127 : -127);
        t.fresh[v] = byte'(((v % 2) == 0) ? 31 : -31);
      end
      // Give each run of 16 values one sum, so it meets all 16 dither values
      if (sweep_next && v / 16 < 255) begin
        int sum;
        sum = v / 16 - 127;
        t.fresh[v] = byte'($urandom_range((sum > 96) ? sum - 127 + 31 : 0,
                                          (sum < -96) ? sum + 127 + 31 : 62) - 31);
        value = byte'(sum - int'(t.fresh[v]));
      end
      if (t.src_fmt) begin
        logic [3:0] code;
        code = 4'($urandom);
        if (v % 2 == 0) t.src_image[64+v/2] = byte'(code);
        else t.src_image[64+v/2] = byte'({code, t.src_image[64+v/2][3:0]});
      end else begin
        t.src_image[64+v] = value;
      end
    end
    tb_harq_model_stored(t.src_image, int'(t.src_fmt), k, t.stored);

    // Source buffer and its poisoned lines
    if (combine) begin
      for (int l = 0; l <= t.src_lines; l++) begin
        u_mem.mem[line_of(t.job.harq_src_addr)+longint'(l)] = src_line(t, l);
        owned[line_of(t.job.harq_src_addr)+longint'(l)] = 1'b1;
      end
      if (hdr == HDR_RD_ERR) u_mem.poison_lines[line_of(t.job.harq_src_addr)] = 1'b1;
      if (t.rd_err) begin
        u_mem.poison_lines[line_of(t.job.harq_src_addr)+longint'(
                           poison_middle?t.src_lines/2+1 : $urandom_range(1, t.src_lines))] = 1'b1;
      end
    end
    if (store) begin
      for (int l = 0; l <= t.dst_lines; l++) owned[line_of(t.job.harq_dst_addr)+longint'(l)] = 1'b1;
      if (hdr == HDR_WR_ERR) u_mem.poison_lines[line_of(t.job.harq_dst_addr)] = 1'b1;
      if (t.wr_err) begin
        u_mem.poison_lines[line_of(t.job.harq_dst_addr)+longint'(
                           poison_middle?t.dst_lines/2+1 : $urandom_range(1, t.dst_lines))] = 1'b1;
      end
    end

    // Expected values from the model, cross-checked against the arithmetic of the specification
    t.model_outside =
        tb_harq_model_combine(k, combine, t.stored, t.fresh, t.model_sums, t.model_engine);
    begin
      int differ;
      byte header[64];
      bit model_mismatch;
      differ = (t.model_outside != outside_count(t) && combine) ? 1 : 0;
      for (int v = 0; v < 3 * k; v++) begin
        if (int'(t.model_sums[v]) != sum_of(
                t, v
            ) || int'(t.model_engine[v]) != sat(
                sum_of(t, v), 31
            ))
          differ++;
      end
      for (int b = 0; b < 64; b++) header[b] = byte'(t.src_hdr[8*b+:8]);
      model_mismatch = (tb_harq_model_check(header, k, int'(t.job.pset), int'(t.job.code)) !=
                        ST_OK);
      if (model_mismatch != header_fails(hdr)) differ++;

      // Whole job on the images, for the engine values and the destination in its format
      if (!combine || !model_mismatch) begin
        byte engine [MAX_VALUES];
        int  status;
        status = tb_harq_model_job(
            k,
            int'(t.job.pset),
            int'(t.job.code),
            int'(combine),
            int'(store),
            int'(t.dst_fmt),
            t.src_image,
            t.fresh,
            engine,
            t.model_dst
        );
        if (status != ST_OK) differ++;
        for (int v = 0; v < 3 * k; v++) if (engine[v] != t.model_engine[v]) differ++;
        if (store && !t.dst_fmt) begin
          for (int v = 0; v < 3 * k; v++) if (t.model_dst[64+v] != t.model_sums[v]) differ++;
        end
      end
      check(differ == 0, $sformatf(
            "job %0d: model and specification differ in %0d values", t.index, differ));
    end

    // Expected outcome
    t.hdr_fail = (combine && (header_fails(hdr) || hdr == HDR_RD_ERR)) ||
        (store && hdr == HDR_WR_ERR);
    t.hdr_status = ((combine && hdr == HDR_RD_ERR) || (store && hdr == HDR_WR_ERR)) ?
        8'(ST_BUS_ERROR) : 8'(ST_HARQ_MISMATCH);
    // A sum write error no longer fails the end mark. It reaches the packer with the outcome.
    t.good_end = (rr == RR_GOOD) && !t.rd_err;
    t.report_bus = (rr == RR_GOOD) && t.rd_err;
    t.outcome_due = t.good_end && store && !t.hdr_fail;
    t.report_input = (rr != RR_GOOD) && (combine || store);
    case (rr)
      RR_GOOD: t.rr_status = 8'(ST_OK);
      RR_FAIL_BEFORE: t.rr_status = chance(50) ? 8'(ST_INPUT_LABEL) : 8'(ST_INPUT_TIMEOUT);
      default: begin
        case ($urandom % 3)
          0: t.rr_status = 8'(ST_INPUT_SHORT);
          1: t.rr_status = 8'(ST_INPUT_LONG);
          default: t.rr_status = 8'(ST_INPUT_TIMEOUT);
        endcase
      end
    endcase
    regions[int'((t.job.harq_src_addr-REGION_BASE)>>16)] = t;
    t.passed_job = t.job;
    if (combine || store) t.passed_job.harq_count = 8'(tb_harq_model_count(combine, t.src_count));
    t.passed_job.harq_src_fmt = combine && t.src_fmt;
    return t;
  endfunction

  function automatic void queue_job(tb_job t);
    all_jobs.push_back(t);
    to_send.push_back(t);
    if (t.hdr_fail) reports_due[report_key(t.job)] = t;
    else expect_pass.push_back(t);
    if (!t.hdr_fail && (t.report_bus || t.report_input)) reports_due[report_key(t.job)] = t;
  endfunction

  function automatic void add_random_job();
    int   k;
    int   flags;
    hdr_e hdr;
    rr_e  rr;
    k = 128 * $urandom_range(1, 64);
    if (chance(15)) k = BIG_K;
    flags = $urandom % 4;
    hdr   = HDR_GOOD;
    if (chance(30)) hdr = hdr_e'($urandom_range(1, 8));
    code_next = $urandom_range(0, 1);
    rr = RR_GOOD;
    if (chance(25)) rr = rr_e'($urandom_range(1, 2));
    queue_job(make_job_fmt(
              k, flags[0], flags[1], chance(50), chance(50), hdr, rr, chance(12), chance(12)));
    code_next = 0;
  endfunction

  // Scheduler side
  always @(posedge clk) begin
    if (!rst_n) begin
      in_job_valid <= 1'b0;
    end else begin
      if (in_job_valid && in_job_ready) void'(to_send.pop_front());
      if (in_job_valid && !in_job_ready) begin
        in_job_valid <= 1'b1;
      end else if (to_send.size() > 0 && chance(job_pct)) begin
        in_job_valid <= 1'b1;
        in_job <= to_send[0].job;
      end else begin
        in_job_valid <= 1'b0;
      end
    end
  end

  // Rate recovery side: jobs in
  always @(posedge clk) begin
    if (rst_n && out_job_valid && out_job_ready) begin
      if (expect_pass.size() == 0) fail($sformatf("job tag %08x passed unexpectedly", out_job.tag));
      else begin
        tb_job t;
        t = expect_pass.pop_front();
        check(out_job === t.passed_job, $sformatf(
              "job %0d handed on as tag %08x count %0d, expected tag %08x count %0d",
              t.index,
              out_job.tag,
              out_job.harq_count,
              t.passed_job.tag,
              t.passed_job.harq_count
              ));
        rr_queue.push_back(t);
      end
    end
    out_job_ready <= rst_n && chance(out_pct);
  end

  // Rate recovery side: groups and end marks out
  always @(posedge clk) begin
    if (!rst_n) begin
      in_grp_valid <= 1'b0;
      rr_cur = null;
    end else begin
      if (in_grp_valid && in_grp_ready) begin
        if (rr_group == rr_groups) rr_cur = null;
        else rr_group++;
      end
      if (!in_grp_valid || in_grp_ready) begin
        if (rr_cur == null && rr_queue.size() > 0) begin
          rr_cur   = rr_queue.pop_front();
          rr_group = 0;
          case (rr_cur.rr)
            RR_GOOD: rr_groups = int'(rr_cur.job.k) / 64;
            RR_FAIL_MID: rr_groups = rr_cur.fail_after;
            default: rr_groups = 0;
          endcase
          loader_expect.push_back(rr_cur);
        end
        if (rr_cur != null && rr_group == rr_hold_group && rr_hold_cycles > 0) begin
          rr_hold_cycles--;
          in_grp_valid <= 1'b0;
        end else if (rr_cur != null && chance(grp_pct)) begin
          alf_grp_t g;
          g = '0;
          g.job = rr_cur.passed_job;
          if (rr_group < rr_groups) begin
            for (int p = 0; p < POS_PER_GROUP; p++) begin
              for (int c = 0; c < 3; c++) begin
                g.pos[p][CH_W*c+:CH_W] = CH_W'(rr_cur.fresh[3*(64*rr_group+p)+c]);
              end
            end
          end else begin
            g.end_mark = 1'b1;
            g.fail = (rr_cur.rr != RR_GOOD);
            g.status = g.fail ? rr_cur.rr_status : 8'(ST_OK);
            if (!g.fail) begin
              g.job.clip_count = rr_cur.job.clip_count;
              g.job.nonzero_count = rr_cur.job.nonzero_count;
            end
          end
          in_grp <= g;
          in_grp_valid <= 1'b1;
        end else begin
          in_grp_valid <= 1'b0;
        end
      end
    end
  end

  // Check the destination buffer once the job's end mark has left, and the sums once the
  // outcome of a good storing job has arrived
  function automatic void check_destination(tb_job t, bit sums);
    int errors;
    logic [AXI_DATA_W-1:0] header_line;
    alf_harq_hdr_t invalid;
    if (!t.job.harq_store) return;
    header_line = u_mem.peek(t.job.harq_dst_addr);
    invalid = '0;
    invalid.format = 2'(t.job.harq_fmt);
    if (t.hdr != HDR_WR_ERR)
      check(header_line === AXI_DATA_W'(invalid), $sformatf(
            "job %0d destination header not written invalid with format %0d: %h",
            t.index,
            t.job.harq_fmt,
            header_line[127:0]
            ));
    if (t.hdr_fail || !t.good_end || !sums) return;
    errors = 0;
    for (int l = 1; l <= t.dst_lines; l++) begin
      logic [AXI_DATA_W-1:0] line;
      logic [AXI_DATA_W-1:0] want;
      line = u_mem.peek(t.job.harq_dst_addr + AXI_ADDR_W'(64 * l));
      want = model_line(t, l);
      if (line !== want) begin
        if (errors < 4) begin
          $display("  job %0d destination line %0d of format %0d: %h expected %h", t.index, l,
                   t.dst_fmt, line[127:0], want[127:0]);
        end
        errors++;
      end
    end
    check(errors == 0, $sformatf("job %0d: %0d stored lines differ", t.index, errors));

    // Note every sum and dither value whose code matched the model
    if (t.dst_fmt && errors == 0) begin
      for (int v = 0; v < 3 * int'(t.job.k); v++) begin
        sweep_seen[int'(t.model_sums[v])+127][
            tb_harq_model_dither(v, int'(t.passed_job.harq_count))] = 1'b1;
      end
    end
  endfunction

  // Loader side
  always @(posedge clk) begin
    if (rst_n && out_grp_valid && out_grp_ready && pass_watch) begin
      if (pass_items == 0) pass_first = cycles;
      pass_last = cycles;
      pass_items++;
    end
    if (rst_n && out_grp_valid && out_grp_ready) begin
      if (loader_expect.size() == 0) fail("group with no job");
      else begin
        tb_job t;
        t = loader_expect[0];
        if (out_grp.job.tag !== t.job.tag) begin
          fail($sformatf("group of job %0d carries tag %08x", t.index, out_grp.job.tag));
        end
        if (!out_grp.end_mark) begin
          int errors;
          errors = 0;
          for (int p = 0; p < POS_PER_GROUP; p++) begin
            for (int c = 0; c < 3; c++) begin
              int v;
              v = 3 * (64 * t.groups_out + p) + c;
              if (out_grp.pos[p][CH_W*c+:CH_W] !== CH_W'(t.model_engine[v])) errors++;
            end
          end
          check(errors == 0, $sformatf(
                "job %0d group %0d: %0d values differ", t.index, t.groups_out, errors));
          t.groups_out++;
          if (t.job.harq_combine) src_beats_used += 3;
        end else begin
          int clip_want;
          clip_want = int'(t.job.clip_count);
          if (t.good_end) begin
            check(
                !out_grp.fail && t.groups_out == int'(t.job.k) / 64 &&
                  int'(out_grp.job.clip_count) == clip_want &&
                  out_grp.job.nonzero_count == t.job.nonzero_count &&
                  out_grp.job.harq_count == t.passed_job.harq_count,
                $sformatf(
                "job %0d good end: fail %0d groups %0d clip %0d expected %0d",
                t.index,
                out_grp.fail,
                t.groups_out,
                out_grp.job.clip_count,
                clip_want
                ));
            good_end_cycles.push_back(cycles);
          end else begin
            check(out_grp.fail, $sformatf("job %0d end mark without fail", t.index));
          end
          check_destination(t, !t.outcome_due);
          if (t.outcome_due) outcome_expect[t.job.engine].push_back(t);
          end_marks++;
          void'(loader_expect.pop_front());
        end
      end
    end
    // Hold the last group of a marked job, so its end mark waits while its sums are answered
    end_held = 1'b0;
    if (rst_n && loader_expect.size() > 0) begin
      tb_job t;
      t = loader_expect[0];
      if (t.end_hold_cycles > 0 && t.groups_out == int'(t.job.k) / 64 - 1) begin
        t.end_hold_cycles--;
        end_held = 1'b1;
      end
    end
    out_grp_ready <= rst_n && chance(load_pct) && !end_held;
  end

  // Packer side: one store outcome per good storing job, on its engine, in end-mark order
  for (genvar e = 0; e < CFG.num_engines; e++) begin : g_packer
    always @(posedge clk) begin
      if (rst_n && store_valid[e] && store_ready[e]) begin
        if (outcome_expect[e].size() == 0) begin
          fail($sformatf("store outcome on engine %0d with no job", e));
        end else begin
          tb_job t;
          t = outcome_expect[e].pop_front();
          check(store_err[e] == t.wr_err, $sformatf(
                "job %0d store outcome error %0d, expected %0d", t.index, store_err[e], t.wr_err));
          check(open_of(wr_open_of, t.index) == 0, $sformatf(
                "job %0d store outcome with %0d destination writes open",
                t.index,
                open_of(
                    wr_open_of, t.index
                )
                ));
          if (!t.wr_err) check_destination(t, 1'b1);
        end
      end
      // Count outcomes offered before their end mark, which a packer takes only with the result
      if (rst_n && store_valid[e] && outcome_expect[e].size() == 0) early_outcomes++;
      store_ready[e] <= rst_n && chance(store_pct) && outcome_expect[e].size() > 0;
    end
  end

  // Reports
  always @(posedge clk) begin
    if (rst_n && rep_valid && rep_ready) begin
      int key;
      key = {rep.qid, rep.rob_idx, rep.engine};
      if (!reports_due.exists(key)) begin
        fail($sformatf("report status %0d for a job that expects none", rep.status));
      end else begin
        tb_job t;
        logic [7:0] want;
        t = reports_due[key];
        // An input failure decides the status over a bus error of the same job
        if (t.hdr_fail) want = t.hdr_status;
        else if (t.report_input) want = t.rr_status;
        else want = 8'(ST_BUS_ERROR);
        check(
            rep.status == want && rep.engine_valid && rep.iterations == '0 &&
              rep.clip_count == '0 && rep.nonzero_count == '0,
            $sformatf("job %0d report status %0d, expected %0d", t.index, rep.status, want));
        if (t.hdr_fail) check_destination(t, 1'b0);
        check(open_of(rd_open_of, t.index) == 0 && open_of(wr_open_of, t.index) == 0, $sformatf(
              "job %0d reported with %0d source reads and %0d destination writes open",
              t.index,
              open_of(
                  rd_open_of, t.index
              ),
              open_of(
                  wr_open_of, t.index
              )
              ));
        t.reported = 1'b1;
        reports_due.delete(key);
      end
    end
    rep_ready <= rst_n && chance(rep_pct);
  end

  // Nothing is offered or taken during reset
  always @(negedge clk) begin
    if (!rst_n && (in_job_ready || out_job_valid || in_grp_ready || out_grp_valid || rep_valid ||
                   rd_req_valid[0] || rd_rsp_ready[0] || wr_req_valid[0] || wr_dat_valid[0] ||
                   wr_rsp_ready[0]))
      fail("a valid or ready output of the combiner is high during reset");
  end

  always @(posedge clk) cycles++;

  // Count the cycles in which a good storing end mark waits for an outcome entry
  always @(posedge clk) begin
    if (rst_n && in_grp_valid && in_grp.end_mark && !in_grp.fail && in_grp.job.harq_store &&
        !dut.store_room)
      room_waits++;
  end

  // Attribute every HARQ burst to its job, and count the bursts still open
  function automatic int open_of(int table_of[int], int index);
    return table_of.exists(index) ? table_of[index] : 0;
  endfunction

  function automatic tb_job job_at(logic [AXI_ADDR_W-1:0] addr);
    int region;
    region = int'((addr - REGION_BASE) >> 16);
    if (!regions.exists(region)) return null;
    return regions[region];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_bursts.delete();
      wr_burst_job.delete();
      rd_open_of.delete();
      wr_open_of.delete();
    end else begin
      if (arvalid && arready) begin
        tb_job t;
        t = job_at(araddr);
        if (t == null) fail($sformatf("read at %h outside every job", araddr));
        else begin
          if (araddr == t.job.harq_src_addr) t.hdr_read_cycle = cycles;
          else t.src_beats += int'(arlen) + 1;
          if (t.reported)
            fail($sformatf("job %0d source read at %h after its report", t.index, araddr));
          rd_bursts.push_back('{index: t.index, addr: araddr, beats: int'(arlen) + 1});
          rd_open_of[t.index] = open_of(rd_open_of, t.index) + 1;
        end
      end
      if (rvalid && rready && rlast && rd_bursts.size() > 0) begin
        rd_open_of[rd_bursts[0].index]--;
        void'(rd_bursts.pop_front());
      end
      if (awvalid && awready) begin
        tb_job t;
        t = job_at(awaddr);
        if (t == null) fail($sformatf("write at %h outside every job", awaddr));
        else begin
          if (t.reported)
            fail($sformatf("job %0d destination write at %h after its report", t.index, awaddr));
          if (awaddr != t.job.harq_dst_addr) begin
            t.sum_bursts++;
            t.sum_beats += int'(awlen) + 1;
          end else if (t.hdr_write_cycle < 0) begin
            t.hdr_write_cycle = cycles;
          end
          if (32'(awaddr[9:6]) + int'(awlen) + 1 > 16)
            fail($sformatf(
                 "job %0d write at %h of %0d beats crosses 1 KB", t.index, awaddr, int'(awlen) + 1
                 ));
          wr_burst_job.push_back(t.index);
          wr_open_of[t.index] = open_of(wr_open_of, t.index) + 1;
          // A write never overtakes an open read of the same lines, as the IDs are not ordered
          foreach (rd_bursts[i]) begin
            if (awaddr < rd_bursts[i].addr + AXI_ADDR_W'(64 * rd_bursts[i].beats) &&
                rd_bursts[i].addr < awaddr + AXI_ADDR_W'(64 * (int'(awlen) + 1)))
              fail($sformatf(
                   "write at %h while the read at %h of job %0d is open",
                   awaddr,
                   rd_bursts[i].addr,
                   rd_bursts[i].index
                   ));
          end
        end
      end
      if (bvalid && bready && wr_burst_job.size() > 0) begin
        wr_open_of[wr_burst_job[0]]--;
        void'(wr_burst_job.pop_front());
      end
    end
  end

  // Source buffers are never written, and nothing is written outside the buffers
  function automatic void check_memory();
    int changed;
    int stray;
    changed = 0;
    foreach (all_jobs[i]) begin
      tb_job t;
      t = all_jobs[i];
      if (t.job.harq_combine && !t.src_overwritten) begin
        for (int l = 1; l <= t.src_lines; l++) begin
          if (u_mem.peek(t.job.harq_src_addr + AXI_ADDR_W'(64 * l)) !== src_line(t, l)) changed++;
        end
        if (u_mem.peek(t.job.harq_src_addr) !== t.src_hdr) changed++;
      end
    end
    check(changed == 0, $sformatf("%0d source lines changed", changed));
    stray = 0;
    foreach (u_mem.mem[key]) if (!owned.exists(key)) stray++;
    check(stray == 0, $sformatf("%0d lines written outside the HARQ buffers", stray));
  endfunction

  function automatic int outcomes_open();
    int n;
    n = 0;
    foreach (outcome_expect[e]) n += outcome_expect[e].size();
    return n;
  endfunction

  // A sum burst, once started, is never held back by the combiner, as the write data channel
  // of the master is shared
  always @(posedge clk) begin
    if (!rst_n) sum_burst_open = 1'b0;
    else begin
      if (sum_burst_open && !wr_dat_valid[0]) sum_gaps++;
      if (wr_dat_valid[0] && wr_dat_ready[0]) sum_burst_open = !wr_dat[0].last;
    end
  end

  function automatic int open_items();
    return to_send.size() + expect_pass.size() + rr_queue.size() + loader_expect.size() +
        reports_due.num() + ((rr_cur != null) ? 1 : 0) + outcomes_open();
  endfunction

  task automatic run_phase(string name);
    int waited;
    waited = 0;
    $display("[%0t] phase %s: %0d jobs", $time, name, to_send.size());
    while (open_items() > 0 && waited < PHASE_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(open_items() == 0, $sformatf(
          "phase %s: %0d jobs to send, %0d to pass, %0d in rate recovery, %0d at the loader, %0d reports",
          name,
          to_send.size(),
          expect_pass.size(),
          rr_queue.size(),
          loader_expect.size(),
          reports_due.num()
          ));
    repeat (50) @(posedge clk);
    check(u_mem.protocol_errors == 0, $sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    $display("[%0t] phase %s done in %0d cycles, %0d end marks, %0d passed, %0d failed", $time,
             name, waited, end_marks, passed, failed);
  endtask

  // Back-to-back combining and storing jobs at full rate in one format
  task automatic run_rate(bit codes);
    good_end_cycles.delete();
    src_beats_used = 0;
    for (int n = 0; n < RATE_JOBS; n++) begin
      queue_job(make_job_fmt(BIG_K, 1'b1, 1'b1, codes, codes, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
    end
    run_phase(codes ? "full rate, 4-bit buffers" : "full rate");
    if (good_end_cycles.size() == RATE_JOBS) begin
      longint span;
      real per_job;
      span = good_end_cycles[RATE_JOBS-1] - good_end_cycles[0];
      per_job = real'(span) / real'(RATE_JOBS - 1);
      if (codes) begin
        $display(
            "throughput: %0d combining and storing jobs of K %0d in 4-bit buffers, %.1f cycles per job, %.3f source beats per cycle",
            RATE_JOBS, BIG_K, per_job, 3.0 * BIG_K / 128.0 / per_job);
      end else begin
        $display(
            "throughput: %0d combining and storing jobs of K %0d, %.1f cycles per job, %.3f source beats per cycle",
            RATE_JOBS, BIG_K, per_job, 3.0 * BIG_K / 64.0 / per_job);
      end
      check(per_job < 2.0 * 3.0 * BIG_K / 64.0, $sformatf("%.1f cycles per job", per_job));

      // Expect one sum burst per 1 KB line that the job's sums touch
      for (int i = all_jobs.size() - RATE_JOBS; i < all_jobs.size(); i++) begin
        int first_line;
        int lines;
        first_line = int'((all_jobs[i].job.harq_dst_addr + 64) >> 10);
        lines = int'((all_jobs[i].job.harq_dst_addr + 64 + 64 * all_jobs[i].dst_lines - 1) >> 10) -
            first_line + 1;
        check(all_jobs[i].sum_bursts == lines, $sformatf(
              "job %0d wrote its sums in %0d bursts, expected %0d",
              all_jobs[i].index,
              all_jobs[i].sum_bursts,
              lines
              ));
        check(
            all_jobs[i].src_beats == all_jobs[i].src_lines &&
              all_jobs[i].sum_beats == all_jobs[i].dst_lines,
            $sformatf(
            "job %0d read %0d and wrote %0d data beats, expected %0d and %0d",
            all_jobs[i].index,
            all_jobs[i].src_beats,
            all_jobs[i].sum_beats,
            all_jobs[i].src_lines,
            all_jobs[i].dst_lines
            ));
      end
      $display("read bursts in flight on ID %0d peaked at %0d", RD_ID, u_mem.max_rd_open_id[RD_ID]);
      check(u_mem.max_rd_open_id[RD_ID] * 16 >= RD_LATENCY, $sformatf(
            "only %0d read bursts in flight against a %0d-cycle latency",
            u_mem.max_rd_open_id[RD_ID],
            RD_LATENCY
            ));
    end else begin
      fail($sformatf(
           "full rate %0d: %0d good end marks of %0d", codes, good_end_cycles.size(), RATE_JOBS));
    end
  endtask

  function automatic void forget_all();
    foreach (outcome_expect[e]) outcome_expect[e].delete();
    to_send.delete();
    expect_pass.delete();
    rr_queue.delete();
    loader_expect.delete();
    reports_due.delete();
  endfunction

  task automatic reset_for(int n);
    rst_n <= 1'b0;
    repeat (n) @(posedge clk);
    forget_all();
    rst_n <= 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("HARQ combiner test, seed %0d", seed);
    passed = 0;
    failed = 0;
    serial = 0;
    cycles = 0;
    end_marks = 0;
    src_beats_used = 0;
    pass_watch = 1'b0;
    pass_items = 0;
    next_region = REGION_BASE;
    u_mem.poison_rate = 0;
    u_mem.latency_min = RD_LATENCY;
    rr_cur = null;
    store_pct = 100;
    rr_hold_group = -1;
    rr_hold_cycles = 0;
    end_held = 1'b0;
    early_outcomes = 0;
    room_waits = 0;
    sum_gaps = 0;
    code_next = 0;
    bad_code_next = -1;

    // Directed: every header case, then every end-mark case, one at a time
    ready_pct = 100;
    latency_max = 0;
    job_pct = 100;
    grp_pct = 100;
    load_pct = 100;
    rep_pct = 100;
    out_pct = 100;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int h = 0; h <= HDR_BAD_CODE; h++) begin
      for (int flags = 1; flags < 4; flags++) begin
        queue_job(make_job(256, flags[0], flags[1], hdr_e'(h), RR_GOOD, 1'b0, 1'b0));
      end
    end
    queue_job(make_job(1024, 1'b1, 1'b1, HDR_GOOD, RR_FAIL_MID, 1'b0, 1'b0));
    queue_job(make_job(1024, 1'b1, 1'b1, HDR_GOOD, RR_FAIL_BEFORE, 1'b0, 1'b0));
    queue_job(make_job(1024, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b1, 1'b0));
    queue_job(make_job(1024, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b1));
    queue_job(make_job(1024, 1'b1, 1'b0, HDR_GOOD, RR_FAIL_MID, 1'b1, 1'b0));
    queue_job(make_job(1024, 1'b0, 1'b1, HDR_GOOD, RR_FAIL_BEFORE, 1'b0, 1'b1));
    queue_job(make_job(128, 1'b0, 1'b0, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
    queue_job(make_job(BIG_K, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));

    // Saturate every sum, and expect CLIP_COUNT to stay rate recovery's
    begin
      tb_job t;
      saturate_next = 1'b1;
      t = make_job(1024, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0);
      saturate_next = 1'b0;
      t.job.clip_count = 16'd5;
      t.passed_job.clip_count = 16'd5;
      check(outside_count(t) == 3 * 1024, "saturating job has a sum inside -31..31");
      queue_job(t);
    end
    // A header mismatch and an error on the invalidating write of the same job: BUS_ERROR wins
    begin
      tb_job both;
      both = make_job(256, 1'b1, 1'b1, HDR_INVALID, RR_GOOD, 1'b0, 1'b0);
      u_mem.poison_lines[line_of(both.job.harq_dst_addr)] = 1'b1;
      both.hdr = HDR_WR_ERR;
      both.hdr_status = 8'(ST_BUS_ERROR);
      queue_job(both);
    end
    run_phase("directed");

    // Input failures before the first beat, each followed by a job without HARQ flags
    for (int flags = 1; flags < 4; flags++) begin
      tb_job t;
      t = make_job(1024, flags[0], flags[1], HDR_GOOD, RR_FAIL_BEFORE, 1'b0, 1'b0);
      t.rr_status = 8'(ST_INPUT_LABEL);
      queue_job(t);
      queue_job(make_job(1024, 1'b0, 1'b0, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
      t = make_job(1024, flags[0], flags[1], HDR_GOOD, RR_FAIL_BEFORE, 1'b0, 1'b0);
      t.rr_status = 8'(ST_INPUT_TIMEOUT);
      queue_job(t);
      queue_job(make_job(1024, 1'b0, 1'b0, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
    end
    queue_job(make_job(1024, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
    run_phase("failures before input");

    // Both formats and both conversions, with each flag alone, back to back
    for (int src = 0; src < 2; src++) begin
      for (int dst = 0; dst < 2; dst++) begin
        queue_job(make_job_fmt(1024, 1'b1, 1'b1, src[0], dst[0], HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
      end
    end
    queue_job(make_job_fmt(256, 1'b1, 1'b0, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
    queue_job(make_job_fmt(256, 1'b0, 1'b1, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
    queue_job(make_job(128, 1'b0, 1'b0, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
    queue_job(make_job_fmt(BIG_K, 1'b1, 1'b1, 1'b1, 1'b0, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
    queue_job(make_job_fmt(BIG_K, 1'b1, 1'b1, 1'b0, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
    queue_job(make_job_fmt(128, 1'b1, 1'b1, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
    run_phase("formats and conversions");

    // Short jobs of random formats back to back, so a beat of one format follows the other's
    for (int n = 0; n < 16; n++) begin
      int flags;
      flags = 1 + $urandom % 3;
      queue_job(make_job_fmt(
                128 * $urandom_range(
                    1, 4
                ),
                flags[0],
                flags[1],
                chance(
                    50
                ),
                chance(
                    50
                ),
                HDR_GOOD,
                RR_GOOD,
                1'b0,
                1'b0
                ));
    end
    run_phase("back-to-back formats");

    // FORMAT 2 and 3 in a source header; a storing job still writes its header invalid
    for (int h = HDR_FORMAT_2; h <= HDR_FORMAT_3; h++) begin
      queue_job(make_job_fmt(256, 1'b1, 1'b0, 1'b1, 1'b0, hdr_e'(h), RR_GOOD, 1'b0, 1'b0));
      queue_job(make_job_fmt(256, 1'b1, 1'b1, 1'b0, 1'b1, hdr_e'(h), RR_GOOD, 1'b0, 1'b0));
      queue_job(make_job_fmt(256, 1'b1, 1'b1, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
    end
    run_phase("source format 2 and 3");

    // Source header CODE against the job's CODE in both formats. A header of the released
    // design holds CODE 0, which reads as binary.
    begin
      int code_mismatches;
      int passes_before;
      code_mismatches = 0;
      passes_before   = expect_pass.size();
      for (int fmt = 0; fmt < 2; fmt++) begin
        for (int flags = 1; flags < 4; flags += 2) begin
          code_next = 1;
          queue_job(make_job_fmt(512, 1'b1, flags[1], fmt[0], !fmt[0], HDR_GOOD, RR_GOOD, 1'b0, 1'b0
                    ));
          for (int bad = 0; bad < 4; bad++) begin
            if (bad == 1) continue;
            bad_code_next = bad;
            queue_job(make_job_fmt(
                      512, 1'b1, flags[1], fmt[0], fmt[0], HDR_BAD_CODE, RR_GOOD, 1'b0, 1'b0));
            code_mismatches++;
          end
          code_next = 0;
          queue_job(make_job_fmt(512, 1'b1, flags[1], fmt[0], fmt[0], HDR_GOOD, RR_GOOD, 1'b0, 1'b0
                    ));
          bad_code_next = 1;
          queue_job(make_job_fmt(
                    512, 1'b1, flags[1], fmt[0], !fmt[0], HDR_BAD_CODE, RR_GOOD, 1'b0, 1'b0));
          code_mismatches++;
        end
        code_next = 1;
        queue_job(make_job_fmt(512, 1'b0, 1'b1, fmt[0], fmt[0], HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
      end
      code_next = 0;
      bad_code_next = -1;
      $display("[%0t] %0d jobs with a source CODE that differs from the job's, %0d that match",
               $time, code_mismatches, expect_pass.size() - passes_before);
    end
    run_phase("source header CODE");

    // A source read error and a destination write error in the middle of 4-bit buffers
    poison_middle = 1'b1;
    queue_job(make_job_fmt(1024, 1'b1, 1'b1, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b1, 1'b0));
    queue_job(make_job_fmt(1024, 1'b1, 1'b1, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b1));
    queue_job(make_job_fmt(1024, 1'b1, 1'b0, 1'b1, 1'b0, HDR_GOOD, RR_GOOD, 1'b1, 1'b0));
    queue_job(make_job_fmt(1024, 1'b0, 1'b1, 1'b0, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b1));
    queue_job(make_job_fmt(1024, 1'b1, 1'b1, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
    poison_middle = 1'b0;
    run_phase("bus errors in 4-bit buffers");

    // Input failures after an odd number of cycles, so the last source beat is half used and
    // its drain must take it whole
    begin
      tb_job half[4];
      int after[4] = '{1, 3, 21, 5};
      foreach (half[i]) begin
        half[i] = make_job_fmt(BIG_K, 1'b1, i < 3, 1'b1, i[0], HDR_GOOD, RR_FAIL_MID, 1'b0, 1'b0);
        half[i].fail_after = after[i];
        queue_job(half[i]);
        queue_job(make_job_fmt(BIG_K, 1'b1, 1'b1, 1'b1, i[1], HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
      end
      queue_job(make_job_fmt(BIG_K, 1'b1, 1'b1, 1'b1, 1'b1, HDR_GOOD, RR_FAIL_BEFORE, 1'b0, 1'b0));
      queue_job(make_job_fmt(BIG_K, 1'b1, 1'b0, 1'b1, 1'b0, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
      run_phase("half-used source beat drained");
      // A failed job reads at most 256 beats beyond those it has combined, a half counting whole
      foreach (half[i]) begin
        int combined;
        combined = (3 * half[i].fail_after + 1) / 2;
        $display("failed job %0d after %0d cycles: %0d of %0d 4-bit source beats read",
                 half[i].index, 3 * half[i].fail_after, half[i].src_beats, half[i].src_lines);
        check(half[i].reported && half[i].src_beats <= combined + 256, $sformatf(
              "failed job %0d read %0d source beats", half[i].index, half[i].src_beats));
      end
    end

    // Every sum from -127 to 127 against every dither value, at two destination counts
    begin
      int missing;
      sweep_next = 1'b1;
      for (int n = 0; n < 2; n++) begin
        queue_job(make_job_fmt(SWEEP_K, 1'b1, 1'b1, 1'b0, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
      end
      sweep_next = 1'b0;
      run_phase("quantizer sweep");
      missing = 0;
      foreach (sweep_seen[sum, dither]) if (!sweep_seen[sum][dither]) missing++;
      $display("quantizer: %0d of %0d pairs of sum and dither checked against the model",
               255 * 16 - missing, 255 * 16);
      check(missing == 0, $sformatf("%0d pairs of sum and dither never checked", missing));
    end

    // A combining job reads A, and the next job stores to A. The memory applies a write at once
    // and answers a read 200 cycles late, so an early invalidating write would be read back.
    begin
      tb_job reader;
      tb_job writer;
      reader = make_job(1024, 1'b1, 1'b0, HDR_GOOD, RR_GOOD, 1'b0, 1'b0);
      writer = make_job(1024, 1'b0, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0);
      writer.job.harq_dst_addr = reader.job.harq_src_addr;
      writer.passed_job.harq_dst_addr = reader.job.harq_src_addr;
      reader.src_overwritten = 1'b1;
      queue_job(reader);
      queue_job(writer);
    end
    run_phase("store to a source being read");

    // A storing job behind a combining job of another buffer writes its header at once
    begin
      tb_job reader;
      tb_job writer;
      reader = make_job(1024, 1'b1, 1'b0, HDR_GOOD, RR_GOOD, 1'b0, 1'b0);
      writer = make_job(1024, 1'b0, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0);
      queue_job(reader);
      queue_job(writer);
      run_phase("store beside a read of another buffer");
      $display("header read of job %0d at cycle %0d, header write of job %0d at cycle %0d",
               reader.index, reader.hdr_read_cycle, writer.index, writer.hdr_write_cycle);
      check(
          reader.hdr_read_cycle >= 0 && writer.hdr_write_cycle >= 0 &&
            writer.hdr_write_cycle < reader.hdr_read_cycle + RD_LATENCY,
          $sformatf(
          "header write at cycle %0d waited for the read of another buffer at cycle %0d",
          writer.hdr_write_cycle,
          reader.hdr_read_cycle
          ));
    end

    // Four combining jobs, then a storing job to the source of the first. That read has returned
    // before the storing job arrives and no job follows it, so its header write must not wait for
    // a later read.
    begin
      tb_job readers[4];
      tb_job writer;
      foreach (readers[i]) readers[i] = make_job(1024, 1'b1, 1'b0, HDR_GOOD, RR_GOOD, 1'b0, 1'b0);
      writer = make_job(1024, 1'b0, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0);
      writer.job.harq_dst_addr = readers[0].job.harq_src_addr;
      writer.passed_job.harq_dst_addr = readers[0].job.harq_src_addr;
      readers[0].src_overwritten = 1'b1;
      foreach (readers[i]) queue_job(readers[i]);
      queue_job(writer);
    end
    run_phase("store to a source read four reads before");

    // Failed jobs stop their source reads and drain the ones in flight, and the next job
    // still combines with its own source
    begin
      tb_job early[4];
      early[0] = make_job(BIG_K, 1'b1, 1'b1, HDR_GOOD, RR_FAIL_MID, 1'b0, 1'b0);
      early[1] = make_job(BIG_K, 1'b1, 1'b0, HDR_GOOD, RR_FAIL_BEFORE, 1'b0, 1'b0);
      early[2] = make_job(BIG_K, 1'b1, 1'b1, HDR_GOOD, RR_FAIL_MID, 1'b0, 1'b0);
      early[3] = make_job(BIG_K, 1'b1, 1'b0, HDR_GOOD, RR_FAIL_MID, 1'b0, 1'b0);
      early[0].fail_after = 4;
      early[2].fail_after = 1;
      early[3].fail_after = 20;
      foreach (early[i]) begin
        queue_job(early[i]);
        queue_job(make_job(BIG_K, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
      end
      run_phase("failed jobs stop their source reads");
      foreach (early[i]) begin
        $display("failed job %0d after %0d groups: %0d of %0d source beats read", early[i].index,
                 (early[i].rr == RR_FAIL_MID) ? early[i].fail_after : 0, early[i].src_beats,
                 3 * BIG_K / 64);
        check(early[i].reported && early[i].src_beats < early[i].src_lines, $sformatf(
              "failed job %0d read %0d source beats", early[i].index, early[i].src_beats));
      end
    end

    // A storing job's input stalls mid-block, and no sum burst holds the write data channel
    begin
      tb_job stalled;
      int gaps_before;
      gaps_before = sum_gaps;
      stalled = make_job(BIG_K, 1'b1, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0);
      rr_hold_group = 61;
      rr_hold_cycles = 3000;
      queue_job(stalled);
      queue_job(make_job(1024, 1'b0, 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
      run_phase("stalled input beside a storing job's write");
      rr_hold_group = -1;
      $display("stalled job %0d wrote %0d sum bursts, %0d data gaps inside a burst", stalled.index,
               stalled.sum_bursts, sum_gaps - gaps_before);
      check(sum_gaps == gaps_before && stalled.sum_bursts >= 3 * BIG_K / 64 / 16, $sformatf(
            "stalled job: %0d sum bursts, %0d gaps", stalled.sum_bursts, sum_gaps - gaps_before));
    end

    // The loader holds the last group of storing jobs while their sum responses return, so each
    // outcome is closed before its end mark leaves
    begin
      tb_job held[6];
      int early_before;
      early_before = early_outcomes;
      foreach (held[i]) begin
        held[i] = make_job(1024, i[0], 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0);
        held[i].end_hold_cycles = 400;
        queue_job(held[i]);
      end
      run_phase("end marks held while sums are answered");
      $display("%0d cycles with a store outcome offered before its end mark",
               early_outcomes - early_before);
      check(early_outcomes > early_before, "no store outcome was offered before its end mark");
    end

    // Six storing jobs of one engine while its packer takes no outcome, so the fifth waits for
    // an outcome entry before its last sum request
    begin
      tb_job full[6];
      store_pct  = 0;
      room_waits = 0;
      foreach (full[i]) begin
        full[i] = make_job(1024, i[0], 1'b1, HDR_GOOD, RR_GOOD, 1'b0, 1'b0);
        full[i].job.engine = '0;
        full[i].passed_job.engine = '0;
        queue_job(full[i]);
      end
      repeat (3000) @(posedge clk);
      store_pct = 100;
      run_phase("full outcome queue");
      $display("%0d cycles with a good storing end mark waiting for an outcome entry", room_waits);
      check(room_waits > 0, "no storing job waited for an outcome entry");
    end

    // Input failures in mid write-back, with write responses at least 600 cycles late
    u_mem.b_latency_min = 600;
    begin
      tb_job slow[3];
      slow[0] = make_job(BIG_K, 1'b1, 1'b1, HDR_GOOD, RR_FAIL_MID, 1'b0, 1'b0);
      slow[1] = make_job(BIG_K, 1'b0, 1'b1, HDR_GOOD, RR_FAIL_MID, 1'b0, 1'b0);
      slow[2] = make_job(BIG_K, 1'b1, 1'b1, HDR_GOOD, RR_FAIL_MID, 1'b0, 1'b1);
      foreach (slow[i]) begin
        slow[i].fail_after = 40 + 10 * i;
        slow[i].rr_status  = 8'(ST_INPUT_TIMEOUT);
        queue_job(slow[i]);
      end
      queue_job(make_job(1024, 1'b0, 1'b0, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
      run_phase("input failures during slow write-back");
      foreach (slow[i]) begin
        check(slow[i].sum_bursts >= 2 && slow[i].reported, $sformatf(
              "job %0d failed after %0d sum bursts, reported %0d",
              slow[i].index,
              slow[i].sum_bursts,
              slow[i].reported
              ));
      end
    end
    u_mem.b_latency_min = 0;

    // Header failures back to back while the report port is mostly held, so that a header
    // report meets a full report register
    rep_pct = 5;
    for (int n = 0; n < 6; n++) begin
      queue_job(make_job(
                128, 1'b1, 1'b0, (n % 2 == 0) ? HDR_BAD_K : HDR_INVALID, RR_GOOD, 1'b0, 1'b0));
      queue_job(make_job(128, 1'b1, 1'b1, HDR_BAD_PSET, RR_GOOD, 1'b0, 1'b0));
    end
    queue_job(make_job(1024, 1'b1, 1'b1, HDR_GOOD, RR_FAIL_MID, 1'b0, 1'b0));
    queue_job(make_job(128, 1'b1, 1'b0, HDR_INVALID, RR_GOOD, 1'b0, 1'b0));
    run_phase("header reports under a held report port");
    rep_pct = 100;

    // Random jobs with backpressure everywhere
    store_pct = 40;
    ready_pct = 70;
    latency_max = 30;
    job_pct = 60;
    grp_pct = 70;
    load_pct = 60;
    rep_pct = 50;
    out_pct = 60;
    for (int n = 0; n < 40; n++) add_random_job();
    run_phase("random");
    store_pct = 100;

    // Back-to-back combining jobs at full rate against the 200-cycle read latency
    ready_pct = 100;
    latency_max = 0;
    job_pct = 100;
    grp_pct = 100;
    load_pct = 100;
    rep_pct = 100;
    out_pct = 100;
    run_rate(1'b0);
    run_rate(1'b1);

    // Jobs without HARQ flags pass at one group or end mark per cycle, with at most one
    // cycle of the rate recovery model between jobs
    pass_items = 0;
    pass_watch = 1'b1;
    for (int n = 0; n < RATE_JOBS; n++) begin
      queue_job(make_job(BIG_K, 1'b0, 1'b0, HDR_GOOD, RR_GOOD, 1'b0, 1'b0));
    end
    run_phase("pass-through rate");
    pass_watch = 1'b0;
    $display("pass-through: %0d groups and end marks in %0d cycles", pass_items,
             pass_last - pass_first + 1);
    check(
        pass_items == RATE_JOBS * (BIG_K / 64 + 1) &&
          pass_last - pass_first + 1 <= pass_items + RATE_JOBS,
        $sformatf(
        "pass-through: %0d groups and end marks in %0d cycles",
        pass_items,
        pass_last - pass_first + 1
        ));

    // Reset in mid-job, then jobs offered from the first cycle after reset
    for (int n = 0; n < 3; n++) begin
      ready_pct = 80;
      latency_max = 20;
      job_pct = 80;
      grp_pct = 80;
      load_pct = 80;
      rep_pct = 80;
      store_pct = 80;
      out_pct = 80;
      for (int j = 0; j < 6; j++) add_random_job();
      repeat (300 + $urandom % 3000) @(posedge clk);
      $display("[%0t] reset with %0d jobs open", $time, open_items());
      reset_for(3 + $urandom % 4);
      for (int j = 0; j < 6; j++) add_random_job();
      run_phase($sformatf("after reset %0d", n));
    end

    check_memory();
    check(sum_gaps == 0, $sformatf("%0d gaps inside sum bursts", sum_gaps));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run after a fixed number of cycles; this is the test's verdict, not a wall-clock limit
  localparam int WATCHDOG_CYCLES = 180_000;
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
