// AXI4 slave memory model with random latency, backpressure and errors

module axi_mem_model
  import alf_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  int unsigned                  ready_pct,
    input  int unsigned                  latency_max,
    input  logic                         w_after_aw,
    input  logic        [  AXI_ID_W-1:0] awid,
    input  logic        [AXI_ADDR_W-1:0] awaddr,
    input  logic        [           7:0] awlen,
    input  logic        [           2:0] awsize,
    input  logic        [           1:0] awburst,
    input  logic                         awlock,
    input  logic        [           3:0] awcache,
    input  logic        [           2:0] awprot,
    input  logic        [           3:0] awqos,
    input  logic                         awvalid,
    output logic                         awready,
    input  logic        [AXI_DATA_W-1:0] wdata,
    input  logic        [AXI_STRB_W-1:0] wstrb,
    input  logic                         wlast,
    input  logic                         wvalid,
    output logic                         wready,
    output logic        [  AXI_ID_W-1:0] bid,
    output logic        [           1:0] bresp,
    output logic                         bvalid,
    input  logic                         bready,
    input  logic        [  AXI_ID_W-1:0] arid,
    input  logic        [AXI_ADDR_W-1:0] araddr,
    input  logic        [           7:0] arlen,
    input  logic        [           2:0] arsize,
    input  logic        [           1:0] arburst,
    input  logic                         arlock,
    input  logic        [           3:0] arcache,
    input  logic        [           2:0] arprot,
    input  logic        [           3:0] arqos,
    input  logic                         arvalid,
    output logic                         arready,
    output logic        [  AXI_ID_W-1:0] rid,
    output logic        [AXI_DATA_W-1:0] rdata,
    output logic        [           1:0] rresp,
    output logic                         rlast,
    output logic                         rvalid,
    input  logic                         rready
);

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
    int                    beat;
    longint                due;
    logic                  err;
  } burst_t;

  // Write bursts in flight at most (interface specification, section "AXI4 master")
  localparam int WR_BURSTS_MAX = 32;

  logic [AXI_DATA_W-1:0] mem[longint unsigned];
  burst_t rd_list[$];
  burst_t aw_list[$];
  burst_t b_list[$];
  longint now;
  int rd_open;
  int wr_open;
  int protocol_errors;
  int max_rd_open;
  int rd_open_id[16];
  int max_rd_open_id[16];
  int max_wr_open;
  int w_ahead_beats;
  longint b_beats[16];
  int r_pick;
  int b_pick;
  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_beat_t;
  w_beat_t w_buf[$];

  initial begin
    now = 0;
    protocol_errors = 0;
    max_rd_open = 0;
    for (int i = 0; i < 16; i++) max_rd_open_id[i] = 0;
    max_wr_open = 0;
    w_ahead_beats = 0;
    r_pick = -1;
    b_pick = -1;
  end

  // Fill pattern and error map of the address space
  function automatic logic [31:0] mix(logic [63:0] x);
    logic [63:0] h;
    h = x * 64'h9E37_79B9_7F4A_7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58_476D_1CE4_E5B9;
    h = h ^ (h >> 32);
    return h[31:0];
  endfunction

  function automatic logic [AXI_DATA_W-1:0] pattern(logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] d;
    for (int i = 0; i < AXI_DATA_W / 32; i++) d[32*i+:32] = mix({addr[63:6], 6'(i)});
    return d;
  endfunction

  // Error map: every line whose hash hits poison_rate, and the lines a test names
  int unsigned poison_rate = 71;
  int unsigned latency_min = 0;
  int unsigned b_latency_min = 0;
  bit poison_lines[longint unsigned];

  function automatic logic poisoned(logic [AXI_ADDR_W-1:0] addr);
    if (poison_lines.exists(longint'(addr >> 6))) return 1'b1;
    if (poison_rate == 0) return 1'b0;
    return (mix({addr[63:6], 6'h3F} ^ 64'h5555) % poison_rate) == 0;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] peek(logic [AXI_ADDR_W-1:0] addr);
    longint unsigned key = longint'(addr >> 6);
    if (mem.exists(key)) return mem[key];
    return pattern(addr);
  endfunction

  function automatic void protocol_error(string msg);
    protocol_errors++;
    if (protocol_errors <= 20) $display("[%0t] AXI slave: %s", $time, msg);
  endfunction

  function automatic void check_burst(string ch, logic [AXI_ADDR_W-1:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic lock,
                                      logic [3:0] cache, logic [2:0] prot, logic [3:0] qos);
    if (addr[5:0] != 0) protocol_error($sformatf("%s address %h not beat aligned", ch, addr));
    if (len > 15) protocol_error($sformatf("%s burst of %0d beats", ch, len + 1));
    if (int'(addr[11:6]) + int'(len) >= 64)
      protocol_error($sformatf("%s burst at %h of %0d beats crosses 4 KB", ch, addr, len + 1));
    if (size != 3'd6 || burst != 2'b01)
      protocol_error($sformatf("%s size %0d burst %0d", ch, size, burst));
    if (lock != 1'b0 || cache != 4'b0011 || prot != 3'b000 || qos != 4'd0)
      protocol_error($sformatf("%s lock %0d cache %b prot %0d qos %0d", ch, lock, cache, prot, qos
                     ));
  endfunction

  function automatic logic chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // Pick a random burst that is due and first of its ID
  function automatic int pick(ref burst_t list[$]);
    int choices[$];
    logic [15:0] seen;
    seen = '0;
    for (int i = 0; i < list.size(); i++) begin
      if (!seen[list[i].id]) begin
        seen[list[i].id] = 1'b1;
        if (list[i].due <= now) choices.push_back(i);
      end
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom%choices.size()];
  endfunction

  // Apply one data beat to the oldest burst that still needs data
  function automatic void apply_beat(w_beat_t beat);
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] line;
    int idx;
    idx  = 0;
    addr = aw_list[idx].addr + AXI_ADDR_W'(64 * aw_list[idx].beat);
    if (poisoned(addr)) aw_list[idx].err = 1'b1;
    line = peek(addr);
    for (int b = 0; b < AXI_STRB_W; b++) if (beat.strb[b]) line[8*b+:8] = beat.data[8*b+:8];
    if (!poisoned(addr)) mem[longint'(addr>>6)] = line;
    if (beat.last != (aw_list[idx].beat == aw_list[idx].len))
      protocol_error($sformatf(
                     "WLAST %0d on beat %0d of a %0d-beat burst",
                     beat.last,
                     aw_list[idx].beat,
                     aw_list[idx].len + 1
                     ));
    if (aw_list[idx].beat == aw_list[idx].len) begin
      burst_t done = aw_list[idx];
      done.due = now + 1 + longint'(b_latency_min) + longint'($urandom % (latency_max + 1));
      b_list.push_back(done);
      aw_list.delete(idx);
    end else begin
      aw_list[idx].beat++;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_list.delete();
      aw_list.delete();
      b_list.delete();
      w_buf.delete();
      rd_open <= 0;
      wr_open <= 0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      for (int i = 0; i < 16; i++) b_beats[i] = 0;
      for (int i = 0; i < 16; i++) rd_open_id[i] = 0;
    end else begin
      int rd_delta;
      int wr_delta;
      rd_delta = 0;
      wr_delta = 0;
      now++;

      // Read address
      if (arvalid && arready) begin
        burst_t rb;
        check_burst("AR", araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos);
        rb.id   = arid;
        rb.addr = araddr;
        rb.len  = int'(arlen);
        rb.beat = 0;
        rb.due  = now + 1 + longint'(latency_min) + longint'($urandom % (latency_max + 1));
        rb.err  = 1'b0;
        rd_list.push_back(rb);
        rd_delta++;
        rd_open_id[arid]++;
        if (rd_open_id[arid] > max_rd_open_id[arid]) max_rd_open_id[arid] = rd_open_id[arid];
        if (rd_open_id[arid] > 16) begin
          protocol_error($sformatf("%0d reads open on ID %0d", rd_open_id[arid], arid));
        end
      end
      arready <= chance(ready_pct);

      // Write address
      if (awvalid && awready) begin
        burst_t wb;
        check_burst("AW", awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos);
        wb.id   = awid;
        wb.addr = awaddr;
        wb.len  = int'(awlen);
        wb.beat = 0;
        wb.due  = 0;
        wb.err  = 1'b0;
        aw_list.push_back(wb);
        wr_delta++;
      end
      // Stall AW harder than W unless W must wait, so data can arrive first
      awready <= chance(w_after_aw ? ready_pct : ready_pct / 4);

      // Write data, held until its address has arrived
      if (wvalid && wready) begin
        if (aw_list.size() == 0) w_ahead_beats++;
        w_buf.push_back('{data: wdata, strb: wstrb, last: wlast});
      end
      while (w_buf.size() > 0 && aw_list.size() > 0) begin
        apply_beat(w_buf[0]);
        void'(w_buf.pop_front());
      end
      wready <= chance(ready_pct) && (!w_after_aw || aw_list.size() > 0) && w_buf.size() < 64;

      // Read data, interleaved between IDs beat by beat
      if (rvalid && rready) begin
        if (rd_list[r_pick].beat == rd_list[r_pick].len) begin
          rd_open_id[rd_list[r_pick].id]--;
          rd_list.delete(r_pick);
          rd_delta--;
        end else begin
          rd_list[r_pick].beat++;
        end
      end
      if (!rvalid || rready) begin
        r_pick = chance(ready_pct) ? pick(rd_list) : -1;
        if (r_pick >= 0) begin
          logic [AXI_ADDR_W-1:0] addr;
          addr = rd_list[r_pick].addr + AXI_ADDR_W'(64 * rd_list[r_pick].beat);
          rvalid <= 1'b1;
          rid <= rd_list[r_pick].id;
          rdata <= peek(addr);
          rresp <= poisoned(addr) ? 2'b10 : 2'b00;
          rlast <= (rd_list[r_pick].beat == rd_list[r_pick].len);
        end else begin
          rvalid <= 1'b0;
        end
      end

      // Write response
      if (bvalid && bready) begin
        b_beats[b_list[b_pick].id] += longint'(b_list[b_pick].len + 1);
        b_list.delete(b_pick);
        wr_delta--;
      end
      if (!bvalid || bready) begin
        b_pick = chance(ready_pct) ? pick(b_list) : -1;
        if (b_pick >= 0) begin
          bvalid <= 1'b1;
          bid <= b_list[b_pick].id;
          bresp <= b_list[b_pick].err ? 2'b10 : 2'b00;
        end else begin
          bvalid <= 1'b0;
        end
      end

      rd_open <= rd_open + rd_delta;
      wr_open <= wr_open + wr_delta;
      if (rd_open + rd_delta > max_rd_open) max_rd_open = rd_open + rd_delta;
      if (wr_open + wr_delta > max_wr_open) max_wr_open = wr_open + wr_delta;
      if (wr_open + wr_delta > WR_BURSTS_MAX)
        protocol_error($sformatf("%0d writes open", wr_open + wr_delta));
    end
  end

endmodule
