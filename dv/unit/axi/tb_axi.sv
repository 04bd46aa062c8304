// AXI master unit testbench

module tb_axi;
  import alf_pkg::*;

  localparam int NUM_RD = 2;
  localparam int NUM_WR = 6;
  localparam logic [NUM_RD-1:0][AXI_ID_W-1:0] RD_IDS = {4'd8, 4'd0};
  localparam logic [NUM_WR-1:0][AXI_ID_W-1:0] WR_IDS = {4'd9, 4'd5, 4'd4, 4'd3, 4'd2, 4'd1};
  localparam int PHASE_TIMEOUT = 400000;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    int                    serial;
  } req_t;

  logic                             clk;
  logic                             rst_n;

  logic            [    NUM_RD-1:0] rd_req_valid;
  logic            [    NUM_RD-1:0] rd_req_ready;
  alf_mem_req_t                     rd_req       [NUM_RD];
  logic            [    NUM_RD-1:0] rd_rsp_valid;
  logic            [    NUM_RD-1:0] rd_rsp_ready;
  alf_mem_rd_rsp_t                  rd_rsp       [NUM_RD];
  logic            [    NUM_WR-1:0] wr_req_valid;
  logic            [    NUM_WR-1:0] wr_req_ready;
  alf_mem_req_t                     wr_req       [NUM_WR];
  logic            [    NUM_WR-1:0] wr_dat_valid;
  logic            [    NUM_WR-1:0] wr_dat_ready;
  alf_mem_wr_dat_t                  wr_dat       [NUM_WR];
  logic            [    NUM_WR-1:0] wr_rsp_valid;
  logic            [    NUM_WR-1:0] wr_rsp_ready;
  alf_mem_wr_rsp_t                  wr_rsp       [NUM_WR];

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
  logic                             w_after_aw;
  int unsigned                      req_pct;
  int unsigned                      dat_pct;
  int unsigned                      rsp_pct;

  alf_axi_master #(
      .NUM_RD(NUM_RD),
      .NUM_WR(NUM_WR),
      .RD_IDS(RD_IDS),
      .WR_IDS(WR_IDS)
  ) dut (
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
      .w_after_aw (w_after_aw),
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

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Scoreboard state
  int passed;
  int failed;
  req_t rd_todo[NUM_RD][$];
  req_t rd_wait[NUM_RD][$];
  req_t rd_cover[NUM_RD][$];
  int rd_cover_done[NUM_RD];
  int rd_beat[NUM_RD];
  logic rd_bad[NUM_RD];
  req_t wr_todo[NUM_WR][$];
  req_t wr_feed[NUM_WR][$];
  req_t wr_wait[NUM_WR][$];
  req_t wr_cover[NUM_WR][$];
  int wr_cover_done[NUM_WR];
  int wr_feed_beat[NUM_WR];
  longint wr_req_beats[NUM_WR];
  longint wr_dat_beats[NUM_WR];
  longint wr_rsp_beats[NUM_WR];
  longint b_base[NUM_WR];
  int rd_done_count;
  int wr_done_count;
  int rd_gen_count;
  int wr_gen_count;
  int serial;
  logic [AXI_ADDR_W-1:0] wr_region[NUM_WR];
  logic first_cycle;
  int burst_errors;
  int crossing_requests;
  longint w_beats_seen;
  longint cycles;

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

  // Write payload of one beat, a function of the request serial
  function automatic logic [AXI_DATA_W-1:0] beat_data(int ser, int beat);
    return u_mem.pattern({32'(ser), 20'(beat), 6'h0, 6'h0} ^ 64'hA5A5_0000_0000_0000);
  endfunction

  function automatic logic [AXI_STRB_W-1:0] beat_strb(int ser, int beat);
    logic [31:0] h = u_mem.mix({32'(ser), 32'(beat)});
    if (h[3:0] < 4'd11) return '1;
    return AXI_STRB_W'({u_mem.mix({32'(ser), 32'(beat + 7777)}), h});
  endfunction

  function automatic logic crosses(req_t r);
    return (int'(r.addr[11:6]) + r.beats) > 64;
  endfunction

  // Random request shapes, biased to page boundaries
  function automatic int random_beats();
    int pick = $urandom % 100;
    if (pick < 35) return 1 + $urandom % 4;
    if (pick < 65) return 1 + $urandom % 32;
    if (pick < 90) return 1 + $urandom % 256;
    return 256 - ($urandom % 3);
  endfunction

  function automatic logic [11:0] random_offset(int beats);
    int pick = $urandom % 100;
    if (pick < 30) return 12'(64 * (64 - 1 - ($urandom % 16)));
    if (pick < 40) return 12'(64 * (64 - ((beats - 1) % 64)));
    return 12'(64 * ($urandom % 64));
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] read_base(int c);
    case ($urandom % 3)
      0: return 64'h0000_0100_0000_0000 * 64'(c + 1);
      1: return 64'h0000_0001_FFF8_0000 + 64'h0000_0200_0000_0000 * 64'(c);
      default: return 64'h7FFF_0000_0000_0000 + 64'h0000_0100_0000_0000 * 64'(c);
    endcase
  endfunction

  function automatic void add_read(int c, logic [AXI_ADDR_W-1:0] addr, int beats);
    req_t r;
    r.addr   = addr;
    r.beats  = beats;
    r.serial = serial++;
    if (crosses(r)) crossing_requests++;
    rd_todo[c].push_back(r);
    rd_gen_count++;
  endfunction

  function automatic void add_write(int c, logic [11:0] offset, int beats);
    req_t r;
    r.addr   = wr_region[c] + AXI_ADDR_W'(offset);
    r.beats  = beats;
    r.serial = serial++;
    wr_region[c] += 64'h8000;
    if (crosses(r)) crossing_requests++;
    wr_todo[c].push_back(r);
    wr_feed[c].push_back(r);
    wr_gen_count++;
  endfunction

  function automatic void add_random(int count);
    for (int n = 0; n < count; n++) begin
      for (int c = 0; c < NUM_RD; c++) begin
        int beats = random_beats();
        add_read(c, read_base(c) + AXI_ADDR_W'(($urandom % 256) << 12) + AXI_ADDR_W'(random_offset(
                 beats)), beats);
      end
      for (int c = 0; c < NUM_WR; c++) begin
        int beats = random_beats();
        add_write(c, random_offset(beats), beats);
      end
    end
  endfunction

  function automatic void add_directed();
    for (int c = 0; c < NUM_RD; c++) begin
      logic [AXI_ADDR_W-1:0] base = 64'h0000_0001_FFFF_0000 + 64'h0000_0200_0000_0000 * 64'(c);
      add_read(c, base + 64'hEFC0, 1);
      add_read(c, base + 64'hEFC0, 2);
      add_read(c, base + 64'hE000, 16);
      add_read(c, base + 64'hE000, 17);
      add_read(c, base + 64'hFFC0, 256);
      add_read(c, base + 64'hF400, 256);
      add_read(c, base + 64'hF000, 64);
    end
    for (int c = 0; c < NUM_WR; c++) begin
      add_write(c, 12'hFC0, 1);
      add_write(c, 12'hFC0, 2);
      add_write(c, 12'h000, 16);
      add_write(c, 12'h000, 17);
      add_write(c, 12'hFC0, 256);
      add_write(c, 12'h400, 256);
      add_write(c, 12'h000, 64);
    end
  endfunction

  function automatic int open_work();
    int n = 0;
    for (int c = 0; c < NUM_RD; c++) n += rd_todo[c].size() + rd_wait[c].size();
    for (int c = 0; c < NUM_WR; c++) n += wr_todo[c].size() + wr_feed[c].size() + wr_wait[c].size();
    return n;
  endfunction

  function automatic int rd_client(logic [AXI_ID_W-1:0] id);
    for (int c = 0; c < NUM_RD; c++) if (RD_IDS[c] == id) return c;
    return -1;
  endfunction

  function automatic int wr_client(logic [AXI_ID_W-1:0] id);
    for (int c = 0; c < NUM_WR; c++) if (WR_IDS[c] == id) return c;
    return -1;
  endfunction

  // Compare one written request with the memory image
  function automatic logic written_ok(req_t r);
    for (int b = 0; b < r.beats; b++) begin
      logic [AXI_ADDR_W-1:0] addr = r.addr + AXI_ADDR_W'(64 * b);
      logic [AXI_DATA_W-1:0] expect_line = u_mem.pattern(addr);
      logic [AXI_DATA_W-1:0] data = beat_data(r.serial, b);
      logic [AXI_STRB_W-1:0] strb = beat_strb(r.serial, b);
      for (int i = 0; i < AXI_STRB_W; i++) if (strb[i]) expect_line[8*i+:8] = data[8*i+:8];
      if (u_mem.peek(addr) !== expect_line) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic request_err(req_t r);
    logic err = 1'b0;
    for (int b = 0; b < r.beats; b++) err |= u_mem.poisoned(r.addr + AXI_ADDR_W'(64 * b));
    return err;
  endfunction

  // Check that a burst continues the oldest open request of its client
  function automatic void cover_burst(string ch, req_t open_req, int open_count, int done,
                                      logic [AXI_ADDR_W-1:0] addr, logic [7:0] len);
    if (open_count == 0) begin
      fail($sformatf("%s burst at %h with no open request", ch, addr));
      burst_errors++;
    end else if (addr != open_req.addr + AXI_ADDR_W'(64 * done) ||
                 done + int'(len) + 1 > open_req.beats) begin
      fail($sformatf(
           "%s burst at %h len %0d does not continue request at %h of %0d beats (%0d done)",
           ch,
           addr,
           len + 1,
           open_req.addr,
           open_req.beats,
           done
           ));
      burst_errors++;
    end
  endfunction

  // Clients and monitors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_RD; c++) begin
        rd_todo[c].delete();
        rd_wait[c].delete();
        rd_cover[c].delete();
        rd_cover_done[c] = 0;
        rd_beat[c] = 0;
        rd_bad[c] = 1'b0;
      end
      for (int c = 0; c < NUM_WR; c++) begin
        wr_todo[c].delete();
        wr_feed[c].delete();
        wr_wait[c].delete();
        wr_cover[c].delete();
        wr_cover_done[c] = 0;
        wr_feed_beat[c] = 0;
        wr_req_beats[c] = 0;
        wr_dat_beats[c] = 0;
        wr_rsp_beats[c] = 0;
        b_base[c] = u_mem.b_beats[WR_IDS[c]];
      end
      rd_req_valid <= '0;
      rd_rsp_ready <= '0;
      wr_req_valid <= '0;
      wr_dat_valid <= '0;
      wr_rsp_ready <= '0;
      first_cycle = 1'b1;
    end else begin
      cycles++;
      if (wvalid && wready) w_beats_seen++;

      // Bursts on the address channels
      if (arvalid && arready) begin
        automatic int c = rd_client(arid);
        if (c < 0) fail($sformatf("AR with unknown ID %0d", arid));
        else if (rd_cover[c].size() == 0) cover_burst("AR", '{default: 0}, 0, 0, araddr, arlen);
        else begin
          cover_burst("AR", rd_cover[c][0], 1, rd_cover_done[c], araddr, arlen);
          rd_cover_done[c] += int'(arlen) + 1;
          if (rd_cover_done[c] >= rd_cover[c][0].beats) begin
            void'(rd_cover[c].pop_front());
            rd_cover_done[c] = 0;
          end
        end
      end
      if (awvalid && awready) begin
        automatic int c = wr_client(awid);
        if (c < 0) fail($sformatf("AW with unknown ID %0d", awid));
        else if (wr_cover[c].size() == 0) cover_burst("AW", '{default: 0}, 0, 0, awaddr, awlen);
        else begin
          cover_burst("AW", wr_cover[c][0], 1, wr_cover_done[c], awaddr, awlen);
          wr_cover_done[c] += int'(awlen) + 1;
          if (wr_cover_done[c] >= wr_cover[c][0].beats) begin
            void'(wr_cover[c].pop_front());
            wr_cover_done[c] = 0;
          end
        end
      end

      // Read clients
      for (int c = 0; c < NUM_RD; c++) begin
        automatic logic held = rd_req_valid[c];
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          rd_wait[c].push_back(rd_todo[c][0]);
          rd_cover[c].push_back(rd_todo[c][0]);
          void'(rd_todo[c].pop_front());
          held = 1'b0;
        end
        if (!held) begin
          if (rd_todo[c].size() > 0 && (first_cycle || chance(req_pct))) begin
            rd_req_valid[c] <= 1'b1;
            rd_req[c] <= '{addr: rd_todo[c][0].addr, beats: 9'(rd_todo[c][0].beats)};
          end else begin
            rd_req_valid[c] <= 1'b0;
          end
        end

        if (rd_rsp_valid[c] && rd_rsp_ready[c]) begin
          if (rd_wait[c].size() == 0) begin
            fail($sformatf("read client %0d got data with no request", c));
          end else begin
            automatic req_t r = rd_wait[c][0];
            automatic logic [AXI_ADDR_W-1:0] addr = r.addr + AXI_ADDR_W'(64 * rd_beat[c]);
            automatic logic final_beat = (rd_beat[c] == r.beats - 1);
            if (rd_rsp[c].data !== u_mem.pattern(
                    addr
                ) || rd_rsp[c].err !== u_mem.poisoned(
                    addr
                ) || rd_rsp[c].last !== final_beat) begin
              if (!rd_bad[c])
                $display(
                    "[%0t] read client %0d beat %0d of %h: data %0s err %0d/%0d last %0d/%0d",
                    $time,
                    c,
                    rd_beat[c],
                    r.addr,
                    (rd_rsp[c].data === u_mem.pattern(
                        addr
                    )) ? "ok" : "wrong",
                    rd_rsp[c].err,
                    u_mem.poisoned(
                        addr
                    ),
                    rd_rsp[c].last,
                    final_beat
                );
              rd_bad[c] = 1'b1;
            end
            if (final_beat || rd_rsp[c].last) begin
              check(!rd_bad[c], $sformatf(
                    "read client %0d request at %h of %0d beats", c, r.addr, r.beats));
              void'(rd_wait[c].pop_front());
              rd_beat[c] = 0;
              rd_bad[c]  = 1'b0;
              rd_done_count++;
            end else begin
              rd_beat[c]++;
            end
          end
        end
        rd_rsp_ready[c] <= chance(rsp_pct);
      end

      // Write clients
      for (int c = 0; c < NUM_WR; c++) begin
        automatic logic   held = wr_req_valid[c];
        automatic longint accepted_beats = wr_req_beats[c];

        if (wr_req_valid[c] && wr_req_ready[c]) begin
          wr_wait[c].push_back(wr_todo[c][0]);
          wr_cover[c].push_back(wr_todo[c][0]);
          wr_req_beats[c] += longint'(wr_todo[c][0].beats);
          void'(wr_todo[c].pop_front());
          held = 1'b0;
        end
        if (!held) begin
          if (wr_todo[c].size() > 0 && (first_cycle || chance(req_pct))) begin
            wr_req_valid[c] <= 1'b1;
            wr_req[c] <= '{addr: wr_todo[c][0].addr, beats: 9'(wr_todo[c][0].beats)};
          end else begin
            wr_req_valid[c] <= 1'b0;
          end
        end

        // Offer data even before the request is taken, the master must wait for it
        held = wr_dat_valid[c];
        if (wr_dat_valid[c] && wr_dat_ready[c]) begin
          wr_dat_beats[c]++;
          if (wr_dat_beats[c] > accepted_beats)
            fail($sformatf("write client %0d data beat taken ahead of its request", c));
          if (wr_feed_beat[c] == wr_feed[c][0].beats - 1) begin
            void'(wr_feed[c].pop_front());
            wr_feed_beat[c] = 0;
          end else begin
            wr_feed_beat[c]++;
          end
          held = 1'b0;
        end
        if (!held) begin
          if (wr_feed[c].size() > 0 && chance(dat_pct)) begin
            automatic req_t r = wr_feed[c][0];
            wr_dat_valid[c] <= 1'b1;
            wr_dat[c] <= '{
                data: beat_data(r.serial, wr_feed_beat[c]),
                strb: beat_strb(r.serial, wr_feed_beat[c]),
                last: (wr_feed_beat[c] == r.beats - 1)
            };
          end else begin
            wr_dat_valid[c] <= 1'b0;
          end
        end

        if (wr_rsp_valid[c] && wr_rsp_ready[c]) begin
          if (wr_wait[c].size() == 0) begin
            fail($sformatf("write client %0d got a response with no request", c));
          end else begin
            automatic req_t r = wr_wait[c][0];
            automatic logic err = request_err(r);
            wr_rsp_beats[c] += longint'(r.beats);
            if (wr_dat_beats[c] < wr_rsp_beats[c])
              fail($sformatf("write client %0d response before its data", c));
            else if (u_mem.b_beats[WR_IDS[c]] - b_base[c] < wr_rsp_beats[c])
              fail($sformatf("write client %0d response before its bursts completed", c));
            else if (wr_rsp[c].err !== err)
              fail($sformatf(
                   "write client %0d request at %h of %0d beats: err %0d, expected %0d",
                   c,
                   r.addr,
                   r.beats,
                   wr_rsp[c].err,
                   err
                   ));
            else if (!err && !written_ok(r))
              fail($sformatf(
                   "write client %0d request at %h of %0d beats: memory differs", c, r.addr, r.beats
                   ));
            else passed++;
            void'(wr_wait[c].pop_front());
            wr_done_count++;
          end
        end
        wr_rsp_ready[c] <= chance(rsp_pct);
      end
      first_cycle = 1'b0;
    end
  end

  // Nothing is offered or taken during reset
  always @(negedge clk) begin
    if (!rst_n) begin
      if (awvalid || arvalid || wvalid || bready || rready || rd_req_ready != '0 ||
          wr_req_ready != '0 || wr_dat_ready != '0 || rd_rsp_valid != '0 || wr_rsp_valid != '0)
        fail("a valid or ready output is high during reset");
    end
  end

  task automatic reset_for(int n);
    rst_n <= 1'b0;
    repeat (n) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
  endtask

  task automatic run_phase(string name);
    int waited = 0;
    int rd_before = rd_done_count;
    int wr_before = wr_done_count;
    int rd_want = 0;
    int wr_want = 0;
    longint start_cycle = cycles;
    longint start_beats = w_beats_seen;
    for (int c = 0; c < NUM_RD; c++) rd_want += rd_todo[c].size();
    for (int c = 0; c < NUM_WR; c++) wr_want += wr_todo[c].size();
    $display("[%0t] phase %s: %0d reads, %0d writes", $time, name, rd_want, wr_want);
    while (open_work() > 0 && waited < PHASE_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    check(open_work() == 0, $sformatf("phase %s finished with %0d requests open", name, open_work()
          ));
    check(rd_done_count - rd_before == rd_want && wr_done_count - wr_before == wr_want, $sformatf(
          "phase %s: %0d of %0d reads and %0d of %0d writes answered",
          name,
          rd_done_count - rd_before,
          rd_want,
          wr_done_count - wr_before,
          wr_want
          ));
    check(u_mem.rd_list.size() == 0 && u_mem.aw_list.size() == 0 && u_mem.b_list.size() == 0,
          $sformatf("phase %s: bursts left open in memory", name));
    $display("[%0t] phase %s done in %0d cycles, W busy %0d%%, %0d passed, %0d failed", $time,
             name, cycles - start_cycle,
             100 * (w_beats_seen - start_beats) / (cycles - start_cycle + 1), passed, failed);
  endtask

  // Start with a reset edge, so the design leaves its random initial state
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("AXI master test, seed %0d", seed);
    passed = 0;
    failed = 0;
    serial = 0;
    cycles = 0;
    w_beats_seen = 0;
    rd_done_count = 0;
    wr_done_count = 0;
    rd_gen_count = 0;
    wr_gen_count = 0;
    burst_errors = 0;
    crossing_requests = 0;
    for (int c = 0; c < NUM_WR; c++)
    wr_region[c] = 64'h0000_8000_FFF0_0000 + 64'h0000_0010_0000_0000 * 64'(c);

    // Directed shapes, full speed
    ready_pct = 100;
    latency_max = 0;
    w_after_aw = 1'b0;
    req_pct = 100;
    dat_pct = 100;
    rsp_pct = 100;
    reset_for(5);
    add_directed();
    run_phase("directed");

    // Random traffic with moderate stalls
    ready_pct = 70;
    latency_max = 40;
    req_pct = 60;
    dat_pct = 80;
    rsp_pct = 80;
    add_random(30);
    run_phase("random");

    // Slow memory that holds W until AW, to fill the outstanding limit
    ready_pct = 50;
    latency_max = 300;
    w_after_aw = 1'b1;
    req_pct = 90;
    dat_pct = 95;
    rsp_pct = 60;
    add_random(30);
    run_phase("slow");

    // Reset in mid-traffic, then traffic from the first cycle after reset
    for (int n = 0; n < 3; n++) begin
      ready_pct   = 60;
      latency_max = 60;
      w_after_aw  = n[0];
      add_random(20);
      repeat (200 + $urandom % 3000) @(posedge clk);
      $display("[%0t] reset in mid-traffic with %0d requests open", $time, open_work());
      reset_for(3 + $urandom % 5);
      add_random(10);
      run_phase($sformatf("after reset %0d", n));
    end

    for (int c = 0; c < NUM_RD; c++) begin
      check(u_mem.max_rd_open_id[RD_IDS[c]] == 16, $sformatf(
            "reads open on ID %0d peaked at %0d", RD_IDS[c], u_mem.max_rd_open_id[RD_IDS[c]]));
    end
    check(u_mem.max_rd_open > 16 && u_mem.max_rd_open <= 16 * NUM_RD, $sformatf(
          "reads open on all IDs peaked at %0d", u_mem.max_rd_open));
    check(u_mem.max_wr_open == u_mem.WR_BURSTS_MAX, $sformatf(
          "writes open peaked at %0d", u_mem.max_wr_open));
    check(u_mem.w_ahead_beats > 0, "no W beat arrived ahead of its AW");
    check(crossing_requests > 50, $sformatf("only %0d requests crossed 4 KB", crossing_requests));
    check(burst_errors == 0, "burst splitting errors");
    check(u_mem.protocol_errors == 0, $sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    $display("%0d reads and %0d writes answered, %0d crossed 4 KB", rd_done_count, wr_done_count,
             crossing_requests);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run after a fixed number of cycles; this is the test's verdict, not a wall-clock limit
  localparam int WATCHDOG_CYCLES = 300_000;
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
