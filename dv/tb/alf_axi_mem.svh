// Memory slave model

virtual class alf_mem_monitor;
  pure virtual function void on_write(longint unsigned addr, bit [511:0] data, bit [63:0] strb,
                                      int id);
  pure virtual function void on_read(longint unsigned addr, int id);
endclass

class alf_axi_mem;
  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    int sent;
    longint unsigned due;
  } rd_burst_t;

  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    int got;
    bit err;
  } wr_burst_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0]  strb;
    bit         last;
  } w_beat_t;

  typedef struct {
    int id;
    bit err;
    longint unsigned due;
  } b_rsp_t;

  axi_vif_t vif;
  alf_mem_monitor monitor;
  int num_engines;
  bit [511:0] lines[longint unsigned];

  // Timing and backpressure
  int read_latency = 20;
  int ar_ready_pct = 70;
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int r_valid_pct = 80;
  int b_valid_pct = 80;
  int b_delay_min = 0;
  int b_delay_max = 8;
  bit reorder_ids = 1'b1;

  // Long holds of the write channels, started at random (chance per 100,000 cycles)
  int hold_chance = 0;
  int hold_max = 2000;
  longint aw_hold_until;
  longint w_hold_until;

  // Error ranges, inclusive low and exclusive high
  longint unsigned rd_err_lo[$];
  longint unsigned rd_err_hi[$];
  longint unsigned wr_err_lo[$];
  longint unsigned wr_err_hi[$];

  rd_burst_t rd_q[$];
  wr_burst_t aw_q[$];
  w_beat_t w_q[$];
  b_rsp_t b_q[$];
  int rd_cur = -1;
  bit r_valid_q;
  bit b_valid_q;
  int max_reads_outstanding;
  int reads_total;
  int writes_total;

  function new(axi_vif_t vif, int num_engines);
    this.vif = vif;
    this.num_engines = num_engines;
  endfunction

  function bit coin(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function void set_backpressure(int pct);
    ar_ready_pct = pct;
    aw_ready_pct = pct;
    w_ready_pct  = pct;
    r_valid_pct  = pct;
    b_valid_pct  = pct;
  endfunction

  // Backdoor access
  function bit [511:0] read_line(longint unsigned addr);
    longint unsigned key = addr >> 6;
    if (lines.exists(key)) return lines[key];
    return '0;
  endfunction

  function void write_line(longint unsigned addr, bit [511:0] data);
    lines[addr>>6] = data;
  endfunction

  function byte unsigned read_byte(longint unsigned addr);
    bit [511:0] line = read_line(addr);
    return line[8*(addr%64)+:8];
  endfunction

  function void write_byte(longint unsigned addr, byte unsigned value);
    bit [511:0] line = read_line(addr);
    line[8*(addr%64)+:8] = value;
    lines[addr>>6] = line;
  endfunction

  function void fill(longint unsigned addr, int bytes, byte unsigned value);
    for (int i = 0; i < bytes; i++) write_byte(addr + longint'(i), value);
  endfunction

  function bit in_ranges(longint unsigned addr, ref longint unsigned lo[$],
                         ref longint unsigned hi[$]);
    foreach (lo[i]) if (addr + 64 > lo[i] && addr < hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  function void add_read_error(longint unsigned lo, longint unsigned hi);
    rd_err_lo.push_back(lo);
    rd_err_hi.push_back(hi);
  endfunction

  function void add_write_error(longint unsigned lo, longint unsigned hi);
    wr_err_lo.push_back(lo);
    wr_err_hi.push_back(hi);
  endfunction

  function void remove_read_error(longint unsigned lo);
    foreach (rd_err_lo[i])
      if (rd_err_lo[i] == lo) begin
        rd_err_lo.delete(i);
        rd_err_hi.delete(i);
        return;
      end
  endfunction

  function void remove_write_error(longint unsigned lo);
    foreach (wr_err_lo[i])
      if (wr_err_lo[i] == lo) begin
        wr_err_lo.delete(i);
        wr_err_hi.delete(i);
        return;
      end
  endfunction

  function void clear_errors();
    rd_err_lo.delete();
    rd_err_hi.delete();
    wr_err_lo.delete();
    wr_err_hi.delete();
  endfunction

  // Burst rules of the master
  function void check_burst(string channel, int id, longint unsigned addr, int len);
    if (addr % 64 != 0)
      alf_log::fail($sformatf("%s burst address 0x%0h not 64-byte aligned", channel, addr));
    if (len > 15) alf_log::fail($sformatf("%s burst of %0d beats exceeds 16", channel, len + 1));
    if ((addr % 4096) + longint'(len + 1) * 64 > 4096)
      alf_log::fail($sformatf(
                    "%s burst at 0x%0h of %0d beats crosses a 4 KB boundary", channel, addr, len + 1
                    ));
    if (channel == "AR" && id != ALF_AXI_ID_DESC && id != ALF_AXI_ID_HARQ_RD)
      alf_log::fail($sformatf("AR with ID %0d, only descriptor and HARQ reads are expected", id));
    if (channel == "AW" && !(id == ALF_AXI_ID_CPL || id == ALF_AXI_ID_HARQ_WR ||
                             (id >= 2 && id < 2 + num_engines)))
      alf_log::fail($sformatf("AW with unexpected ID %0d", id));
  endfunction

  function void clear();
    rd_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    rd_cur = -1;
    r_valid_q = 1'b0;
    b_valid_q = 1'b0;
  endfunction

  task drive_idle();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.arready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
  endtask

  // Commit buffered write beats against their bursts
  function void commit_writes();
    while (w_q.size() > 0 && aw_q.size() > 0) begin
      w_beat_t beat = w_q.pop_front();
      longint unsigned addr = aw_q[0].addr + longint'(aw_q[0].got) * 64;
      bit last_expected = (aw_q[0].got == aw_q[0].beats - 1);
      if (beat.last != last_expected)
        alf_log::fail($sformatf(
                      "WLAST %0d on beat %0d of a %0d-beat burst at 0x%0h",
                      beat.last,
                      aw_q[0].got,
                      aw_q[0].beats,
                      aw_q[0].addr
                      ));
      if (monitor != null) monitor.on_write(addr, beat.data, beat.strb, aw_q[0].id);
      if (in_ranges(addr, wr_err_lo, wr_err_hi)) aw_q[0].err = 1'b1;
      else begin
        bit [511:0] line = read_line(addr);
        for (int b = 0; b < 64; b++) if (beat.strb[b]) line[8*b+:8] = beat.data[8*b+:8];
        lines[addr>>6] = line;
      end
      writes_total++;
      aw_q[0].got++;
      if (aw_q[0].got == aw_q[0].beats) begin
        b_rsp_t rsp;
        rsp.id  = aw_q[0].id;
        rsp.err = aw_q[0].err;
        rsp.due = now_cycle + longint'($urandom_range(b_delay_max, b_delay_min));
        b_q.push_back(rsp);
        void'(aw_q.pop_front());
      end
    end
  endfunction

  // Oldest due burst of each ID, picked at random across IDs
  function int pick_read();
    int candidates[$];
    bit [15:0] seen;
    seen = '0;
    foreach (rd_q[i]) begin
      if (!seen[rd_q[i].id] && rd_q[i].due <= now_cycle) candidates.push_back(i);
      seen[rd_q[i].id] = 1'b1;
      if (!reorder_ids) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        clear();
        drive_idle();
        continue;
      end

      // Accept requests and data
      if (vif.arvalid && vif.arready) begin
        rd_burst_t burst;
        check_burst("AR", int'(vif.arid), vif.araddr, int'(vif.arlen));
        burst.id = int'(vif.arid);
        burst.addr = vif.araddr;
        burst.beats = int'(vif.arlen) + 1;
        burst.sent = 0;
        burst.due = now_cycle + longint'(read_latency);
        rd_q.push_back(burst);
        if (rd_q.size() > max_reads_outstanding) max_reads_outstanding = rd_q.size();
      end
      if (vif.awvalid && vif.awready) begin
        wr_burst_t burst;
        check_burst("AW", int'(vif.awid), vif.awaddr, int'(vif.awlen));
        burst.id = int'(vif.awid);
        burst.addr = vif.awaddr;
        burst.beats = int'(vif.awlen) + 1;
        burst.got = 0;
        burst.err = 1'b0;
        aw_q.push_back(burst);
      end
      if (vif.wvalid && vif.wready) begin
        w_beat_t beat;
        beat.data = vif.wdata;
        beat.strb = vif.wstrb;
        beat.last = vif.wlast;
        w_q.push_back(beat);
      end
      commit_writes();

      // Retire response beats
      if (r_valid_q && vif.rready) begin
        longint unsigned addr = rd_q[rd_cur].addr + longint'(rd_q[rd_cur].sent) * 64;
        if (monitor != null) monitor.on_read(addr, rd_q[rd_cur].id);
        reads_total++;
        rd_q[rd_cur].sent++;
        if (rd_q[rd_cur].sent == rd_q[rd_cur].beats) begin
          rd_q.delete(rd_cur);
          rd_cur = -1;
        end
        r_valid_q = 1'b0;
      end
      if (b_valid_q && vif.bready) begin
        void'(b_q.pop_front());
        b_valid_q = 1'b0;
      end

      // Drive the next cycle
      vif.arready <= coin(ar_ready_pct);
      if (hold_chance > 0 && int'($urandom_range(99999)) < hold_chance) begin
        longint hold_end = longint'(now_cycle) + longint'($urandom_range(hold_max, hold_max / 4));
        if ($urandom_range(1)) aw_hold_until = hold_end;
        else w_hold_until = hold_end;
      end
      vif.awready <= coin(aw_ready_pct) && longint'(now_cycle) >= aw_hold_until;
      vif.wready  <= coin(w_ready_pct) && longint'(now_cycle) >= w_hold_until;
      if (!r_valid_q) begin
        if (rd_cur < 0) rd_cur = pick_read();
        if (rd_cur >= 0 && coin(r_valid_pct)) begin
          longint unsigned addr = rd_q[rd_cur].addr + longint'(rd_q[rd_cur].sent) * 64;
          r_valid_q = 1'b1;
          vif.rid   <= 4'(rd_q[rd_cur].id);
          vif.rdata <= read_line(addr);
          vif.rresp <= in_ranges(addr, rd_err_lo, rd_err_hi) ? 2'b10 : 2'b00;
          vif.rlast <= (rd_q[rd_cur].sent == rd_q[rd_cur].beats - 1);
        end
      end
      vif.rvalid <= r_valid_q;
      if (!b_valid_q && b_q.size() > 0 && b_q[0].due <= now_cycle && coin(b_valid_pct)) begin
        b_valid_q = 1'b1;
        vif.bid   <= 4'(b_q[0].id);
        vif.bresp <= b_q[0].err ? 2'b10 : 2'b00;
      end
      vif.bvalid <= b_valid_q;
    end
  endtask
endclass
