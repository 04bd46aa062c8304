// Host register and statistics unit testbench

module tb_host;
  import alf_pkg::*;

  localparam alf_cfg_t CFG = ALF_CFG_SHIP;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  logic                                        clk;
  logic                                        rst_n;

  logic           [AXIL_ADDR_W-1:0]            awaddr;
  logic                                        awvalid;
  logic                                        awready;
  logic           [AXIL_DATA_W-1:0]            wdata;
  logic           [            3:0]            wstrb;
  logic                                        wvalid;
  logic                                        wready;
  logic           [            1:0]            bresp;
  logic                                        bvalid;
  logic                                        bready;
  logic           [AXIL_ADDR_W-1:0]            araddr;
  logic                                        arvalid;
  logic                                        arready;
  logic           [AXIL_DATA_W-1:0]            rdata;
  logic           [            1:0]            rresp;
  logic                                        rvalid;
  logic                                        rready;

  alf_queue_cfg_t                              qcfg            [NUM_QUEUES];
  alf_queue_sts_t                              qsts            [NUM_QUEUES];
  alf_pset_t                                   psets           [ NUM_PSETS];
  logic           [           15:0]            lead_time;
  logic           [           23:0]            input_timeout;
  logic           [            7:0]            epoch;
  logic                                        cpl_event_valid;
  alf_cpl_event_t                              cpl_event;
  logic                                        llr_drop;
  logic                                        bit_drop;
  logic                                        irq;

  alf_host_regs #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (awaddr),
      .s_axil_awprot  (3'b000),
      .s_axil_awvalid (awvalid),
      .s_axil_awready (awready),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   (wstrb),
      .s_axil_wvalid  (wvalid),
      .s_axil_wready  (wready),
      .s_axil_bresp   (bresp),
      .s_axil_bvalid  (bvalid),
      .s_axil_bready  (bready),
      .s_axil_araddr  (araddr),
      .s_axil_arprot  (3'b000),
      .s_axil_arvalid (arvalid),
      .s_axil_arready (arready),
      .s_axil_rdata   (rdata),
      .s_axil_rresp   (rresp),
      .s_axil_rvalid  (rvalid),
      .s_axil_rready  (rready),
      .qcfg           (qcfg),
      .qsts           (qsts),
      .psets          (psets),
      .lead_time      (lead_time),
      .input_timeout  (input_timeout),
      .epoch          (epoch),
      .cpl_event_valid(cpl_event_valid),
      .cpl_event      (cpl_event),
      .llr_drop_event (llr_drop),
      .bit_drop_event (bit_drop),
      .irq            (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Hold reset from time zero with no edge, as at power-on, so the first clock edge in reset
  // is the first event the flops see
  initial rst_n = 1'b0;

  int passed;
  int failed;
  int stall_pct;

  function automatic logic chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic void check(logic ok, string msg);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 40) $display("[%0t] FAIL: %s", $time, msg);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------

  typedef enum {
    K_NONE,
    K_RO_CONST,
    K_RW,
    K_W1C,
    K_TIMEOUT,
    K_SIZE,
    K_STATUS,
    K_COUNTER,
    K_DROP,
    K_LAST_ERROR,
    K_RSVD
  } kind_e;

  localparam int NUM_COUNTERS = 6;
  localparam int C_BLOCKS = 0;
  localparam int C_CRC_FAIL = 1;
  localparam int C_CLIPPED = 2;
  localparam int C_ENC_BLOCKS = 3;
  localparam int C_DEC_ERRORS = 4;
  localparam int C_ENC_ERRORS = 5;

  logic [31:0] model   [int];
  longint unsigned counters[NUM_QUEUES][NUM_COUNTERS];
  logic [31:0] shadows[NUM_QUEUES][NUM_COUNTERS];
  logic [7:0] last_error[NUM_QUEUES][2];
  longint unsigned drops;
  logic [31:0] drop_shadow;
  logic [15:0] dq_cons [NUM_QUEUES];
  logic [15:0] cq_prod [NUM_QUEUES];
  logic        busy    [NUM_QUEUES];

  function automatic kind_e kind_of(int addr, output logic [31:0] mask);
    mask = 32'hFFFF_FFFF;
    if (addr[1:0] != 0) return K_NONE;
    if (addr >= 'h1000 && addr < 'h1800) begin
      int offset = addr & 'h7F;
      if (offset == 'h00) mask = 32'h0000_1FF7;
      else if (offset >= 'h04 && offset <= 'h14) mask = 32'h0000_1FFF;
      else if (offset == 'h18) mask = 32'h00FF_FFFF;
      else if (offset >= 'h40 && offset[2]) mask = 32'h0000_031F;
      else if (offset >= 'h40) mask = 32'hFFFF_FFFF;
      else return K_NONE;
      return K_RW;
    end
    if (addr >= 'h100 && addr < 'h200) begin
      case (addr & 'h3F)
        'h00, 'h14: mask = 32'hFFFF_FFC0;
        'h04, 'h18: mask = 32'hFFFF_FFFF;
        'h08, 'h1C: begin
          mask = 32'hF;
          return K_SIZE;
        end
        'h0C, 'h24: mask = 32'hFFFF;
        'h10, 'h20, 'h2C: return K_STATUS;
        'h28: mask = 32'h1;
        default: return K_RSVD;
      endcase
      return K_RW;
    end
    if (addr >= 'h200 && addr < 'h300) begin
      if ((addr & 'h3F) < 'h30) return K_COUNTER;
      if ((addr & 'h3F) == 'h30) return K_LAST_ERROR;
      return K_RSVD;
    end
    case (addr)
      'h000, 'h004: return K_RO_CONST;
      'h010: begin
        mask = 32'hF0F;
        return K_W1C;
      end
      'h014: mask = 32'hF0F;
      'h018: mask = 32'hFFFF;
      'h01C: begin
        mask = 32'hFF_FFFF;
        return K_TIMEOUT;
      end
      'h020: mask = 32'hFF;
      'h024, 'h028: return K_DROP;
      default: return K_NONE;
    endcase
    return K_RW;
  endfunction

  function automatic void model_reset();
    model.delete();
    w1c_armed = 1'b0;
    irq_set_last = 0;
    model['h018] = 1632;
    model['h01C] = 2048;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      model['h108+'h40*q] = 2;
      model['h11C+'h40*q] = 2;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counters[q][i] = 0;
        shadows[q][i] = 0;
      end
      last_error[q][0] = 0;
      last_error[q][1] = 0;
    end
    drops = 0;
    drop_shadow = 0;
    read_open = 1'b0;
    write_addr_open = 1'b0;
    write_data_open = 1'b0;
    clear_due = 1'b0;
  endfunction

  function automatic logic [31:0] stored(int addr);
    if (model.exists(addr)) return model[addr];
    return 0;
  endfunction

  function automatic logic [1:0] model_read(int addr, output logic [31:0] value);
    logic [31:0] mask;
    kind_e kind = kind_of(addr, mask);
    int q = (addr - 'h100) / 'h40;
    value = 0;
    case (kind)
      K_NONE: return SLVERR;
      K_RO_CONST:
      value = (addr == 0) ? 32'h414C_4631 : {16'(CFG.k_max), 8'(CFG.num_lanes), 8'(CFG.num_engines)};
      K_STATUS: begin
        case (addr & 'h3F)
          'h10: value = 32'(dq_cons[q]);
          'h20: value = 32'(cq_prod[q]);
          default: value = 32'(busy[q]);
        endcase
      end
      K_COUNTER: begin
        automatic int sq = (addr - 'h200) / 'h40;
        automatic int i = (addr & 'h3F) / 8;
        value = addr[2] ? shadows[sq][i] : counters[sq][i][31:0];
      end
      K_LAST_ERROR: begin
        automatic int sq = (addr - 'h200) / 'h40;
        value = {16'd0, last_error[sq][1], last_error[sq][0]};
      end
      K_DROP: value = addr[2] ? drops[31:0] : drop_shadow;
      K_RSVD: value = 0;
      default: value = stored(addr) & mask;
    endcase
    return OKAY;
  endfunction

  function automatic logic [1:0] model_write(int addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    logic [31:0] merged;
    kind_e kind = kind_of(addr, mask);
    merged = stored(addr);
    for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    case (kind)
      K_NONE: return SLVERR;
      K_RW: model[addr] = merged & mask;
      K_W1C: begin
        logic [31:0] ones = 0;
        for (int b = 0; b < 4; b++) if (strb[b]) ones[8*b+:8] = data[8*b+:8];
        w1c_bits  = ones & mask;
        w1c_armed = 1'b1;
      end
      K_TIMEOUT: if ((merged & mask) != 0) model[addr] = merged & mask;
      K_SIZE: begin
        logic [3:0] size = merged[3:0];
        if (size < 2) size = 2;
        if (size > 12) size = 12;
        model[addr] = 32'(size);
      end
      default: ;
    endcase
    return OKAY;
  endfunction

  logic [31:0] w1c_bits;
  logic        w1c_armed;
  logic [31:0] irq_set_last;

  // Port-level timing of the statistics, from the register port rules: a write takes effect at
  // the edge after both of its halves were accepted (the edge at which the response appears),
  // and a read returns the state between the edge that accepted its address and the next one.
  logic        read_open;
  int          read_addr;
  logic [31:0] read_expect;
  logic [ 1:0] read_expect_resp;
  logic        write_addr_open;
  logic        write_data_open;
  int          write_addr;
  logic        clear_due;
  int          clear_addr;

  // Apply one completion event to the counter model
  function automatic void count_event(int q, logic encode, int status, int clip);
    if (!encode && status <= 2) counters[q][C_BLOCKS]++;
    if (!encode && status == 1) counters[q][C_CRC_FAIL]++;
    counters[q][C_CLIPPED] += longint'(clip);
    if (encode && status == 0) counters[q][C_ENC_BLOCKS]++;
    if (!encode && status >= 3) begin
      counters[q][C_DEC_ERRORS]++;
      last_error[q][0] = 8'(status);
    end
    if (encode && status >= 3) begin
      counters[q][C_ENC_ERRORS]++;
      last_error[q][1] = 8'(status);
    end
  endfunction

  // Clear the counter behind a written address
  function automatic void clear_at(int addr);
    logic [31:0] mask;
    case (kind_of(addr, mask))
      K_COUNTER: counters[(addr-'h200)/'h40][(addr&'h3F)/8] = 0;
      K_LAST_ERROR: begin
        last_error[(addr-'h200)/'h40][0] = 0;
        last_error[(addr-'h200)/'h40][1] = 0;
      end
      K_DROP: drops = 0;
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      read_open = 1'b0;
      write_addr_open = 1'b0;
      write_data_open = 1'b0;
      clear_due = 1'b0;
    end else begin
      // Read value of the cycle that just ended, and the shadow it loads
      if (read_open) begin
        logic [31:0] mask;
        automatic kind_e kind = kind_of(read_addr, mask);
        read_expect_resp = model_read(read_addr, read_expect);
        if (kind == K_COUNTER && !read_addr[2]) begin
          shadows[(read_addr-'h200)/'h40][(read_addr&'h3F)/8] =
              counters[(read_addr-'h200)/'h40][(read_addr&'h3F)/8][63:32];
        end
        if (kind == K_DROP && read_addr[2]) drop_shadow = drops[63:32];
        read_open = 1'b0;
      end
      if (arvalid && arready) begin
        read_open = 1'b1;
        read_addr = int'(araddr);
      end

      // Clears, then the updates of the same edge
      if (clear_due) begin
        clear_at(clear_addr);
        clear_due = 1'b0;
      end
      if (w1c_armed && bvalid) begin
        model['h010] = (stored('h010) & ~w1c_bits) | irq_set_last;
        w1c_armed = 1'b0;
      end
      irq_set_last = 0;
      if (llr_drop) drops++;
      if (bit_drop) drops++;
      if (cpl_event_valid) begin
        automatic int q = int'(cpl_event.qid);
        automatic logic [7:0] status = cpl_event.status;
        irq_set_last = (32'h1 << q) | ((status >= 3) ? (32'h100 << q) : 0);
        model['h010] = stored('h010) | irq_set_last;
        count_event(q, cpl_event.encode, int'(status), int'(cpl_event.clip_count));
      end

      // A write takes effect one edge after both halves are in
      if (awvalid && awready) begin
        write_addr_open = 1'b1;
        write_addr = int'(awaddr);
      end
      if (wvalid && wready) write_data_open = 1'b1;
      if (write_addr_open && write_data_open) begin
        clear_due = 1'b1;
        clear_addr = write_addr;
        write_addr_open = 1'b0;
        write_data_open = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bus tasks
  // ---------------------------------------------------------------------------

  task automatic send_aw(int addr);
    repeat ($urandom % 3) @(posedge clk);
    awaddr  <= AXIL_ADDR_W'(addr);
    awvalid <= 1'b1;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
  endtask

  task automatic send_w(logic [31:0] data, logic [3:0] strb);
    repeat ($urandom % 3) @(posedge clk);
    wdata  <= data;
    wstrb  <= strb;
    wvalid <= 1'b1;
    do @(posedge clk); while (!wready);
    wvalid <= 1'b0;
  endtask

  task automatic bus_write(int addr, logic [31:0] data, logic [3:0] strb, output logic [1:0] resp);
    fork
      send_aw(addr);
      send_w(data, strb);
    join
    while (chance(stall_pct)) @(posedge clk);
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
    // Let the model monitor run for this edge first
    #1;
  endtask

  task automatic bus_read(int addr, output logic [31:0] data, output logic [1:0] resp);
    arvalid <= 1'b1;
    araddr  <= AXIL_ADDR_W'(addr);
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    while (chance(stall_pct)) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
    #1;
  endtask

  // Write through the bus and the model, and check the response
  task automatic reg_write(int addr, logic [31:0] data, logic [3:0] strb);
    logic [ 1:0] resp;
    logic [ 1:0] want;
    logic [31:0] mask;
    if (kind_of(addr, mask) == K_W1C) begin
      want = model_write(addr, data, strb);
      bus_write(addr, data, strb, resp);
    end else begin
      bus_write(addr, data, strb, resp);
      want = model_write(addr, data, strb);
    end
    check(resp === want, $sformatf("write %h: response %0d, expected %0d", addr, resp, want));
  endtask

  task automatic reg_check(int addr);
    logic [31:0] data;
    logic [31:0] want;
    logic [ 1:0] resp;
    logic [ 1:0] want_resp;
    bus_read(addr, data, resp);
    want = read_expect;
    want_resp = read_expect_resp;
    check(resp === want_resp && data === want, $sformatf(
          "read %h: %h/%0d, expected %h/%0d", addr, data, resp, want, want_resp));
  endtask

  // ---------------------------------------------------------------------------
  // Address lists
  // ---------------------------------------------------------------------------

  int all_addrs[$];
  int rw_addrs [$];

  function automatic void build_lists();
    logic [31:0] mask;
    all_addrs.delete();
    rw_addrs.delete();
    for (int a = 0; a < 'h300; a += 4) all_addrs.push_back(a);
    for (int a = 'h1000; a < 'h1800; a += 4) all_addrs.push_back(a);
    all_addrs.push_back('h0FFC);
    all_addrs.push_back('h1800);
    all_addrs.push_back('h2000);
    all_addrs.push_back('hFFFC);
    foreach (all_addrs[i]) begin
      kind_e kind = kind_of(all_addrs[i], mask);
      if (kind != K_NONE && kind != K_RO_CONST && kind != K_STATUS && kind != K_COUNTER &&
          kind != K_DROP && kind != K_LAST_ERROR && kind != K_RSVD)
        rw_addrs.push_back(all_addrs[i]);
    end
  endfunction

  // Compare every output port with the model
  task automatic check_outputs();
    logic ok = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int b = 'h100 + 'h40 * q;
      ok &= qcfg[q].enable === stored(b + 'h28) [0];
      ok &= qcfg[q].dq_base === {stored(b + 'h04), stored(b + 'h00)};
      ok &= qcfg[q].dq_log2 === stored(b + 'h08) [3:0];
      ok &= qcfg[q].dq_prod === stored(b + 'h0C) [15:0];
      ok &= qcfg[q].cq_base === {stored(b + 'h18), stored(b + 'h14)};
      ok &= qcfg[q].cq_log2 === stored(b + 'h1C) [3:0];
      ok &= qcfg[q].cq_cons === stored(b + 'h24) [15:0];
    end
    check(ok, "queue configuration outputs");
    ok = 1'b1;
    for (int n = 0; n < NUM_PSETS; n++) begin
      int b = 'h1000 + 'h80 * n;
      logic [31:0] ctrl = stored(b);
      ok &= psets[n].valid === ctrl[0];
      ok &= psets[n].code === ctrl[2:1];
      ok &= psets[n].ext_scale === ctrl[7:4];
      ok &= psets[n].crc_len === ctrl[12:8];
      ok &= psets[n].p === stored(b + 'h04) [12:0];
      for (int l = 0; l < 4; l++) ok &= psets[n].s[l] === stored(b + 'h08 + 4 * l) [12:0];
      ok &= psets[n].crc_poly === stored(b + 'h18) [23:0];
      for (int r = 0; r < NUM_RATES; r++) begin
        logic [31:0] mask_word = stored(b + 'h40 + 8 * r);
        logic [31:0] period_word = stored(b + 'h44 + 8 * r);
        ok &= psets[n].rates[r] === {period_word[9:8], mask_word[15:0], mask_word[31:16], period_word[4:0]};
      end
    end
    check(ok, "parameter set outputs");
    check(lead_time === stored('h018) [15:0] && input_timeout === stored('h01C
          ) [23:0] && epoch === stored('h020) [7:0], "timing and epoch outputs");
    check(irq === ((stored('h010) & stored('h014)) != 0), "interrupt output");
  endtask

  // An encode completion never carries a clip count
  function automatic alf_cpl_event_t make_event(int q, logic encode, int status, int clip);
    return '{qid: QUEUE_W'(q), encode: encode, status: 8'(status),
             clip_count: encode ? 16'd0 : 16'(clip)};
  endfunction

  task automatic pulse_event(int q, logic encode, int status, int clip);
    cpl_event_valid <= 1'b1;
    cpl_event <= make_event(q, encode, status, clip);
    @(posedge clk);
    cpl_event_valid <= 1'b0;
  endtask

  // Events on back-to-back cycles; lowering valid between calls of pulse_event would lose them
  task automatic pulse_events(int q, logic encode, int status, int clip, int count);
    cpl_event_valid <= 1'b1;
    cpl_event <= make_event(q, encode, status, clip);
    repeat (count) @(posedge clk);
    cpl_event_valid <= 1'b0;
  endtask

  function automatic int stat_addr(int q, int counter, logic high);
    return 'h200 + 'h40 * q + 8 * counter + (high ? 4 : 0);
  endfunction

  // Read a counter low word first, and check both words against the monitor
  task automatic counter_check(int q, int counter);
    reg_check(stat_addr(q, counter, 1'b0));
    reg_check(stat_addr(q, counter, 1'b1));
  endtask

  // Read a 64-bit value as software does
  task automatic read_pair(int addr_lo, int addr_hi, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    logic [ 1:0] resp;
    bus_read(addr_lo, low, resp);
    bus_read(addr_hi, high, resp);
    value = {high, low};
  endtask

  // A write whose clear meets a completion event and drop events in the same cycle
  task automatic write_with_event(int addr, int q, logic encode, int status, int clip, logic llr,
                                  logic bits);
    @(posedge clk);
    awaddr  <= AXIL_ADDR_W'(addr);
    awvalid <= 1'b1;
    wdata   <= $urandom;
    wstrb   <= 4'($urandom);
    wvalid  <= 1'b1;
    do @(posedge clk); while (!(awready && wready));
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    cpl_event_valid <= 1'b1;
    cpl_event <= make_event(q, encode, status, clip);
    llr_drop <= llr;
    bit_drop <= bits;
    @(posedge clk);
    cpl_event_valid <= 1'b0;
    llr_drop <= 1'b0;
    bit_drop <= 1'b0;
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
    #1;
  endtask

  // A low-word read whose address is taken in the cycle of a completion event
  task automatic read_with_event(int addr, int q, int clip, output logic [31:0] data);
    @(posedge clk);
    araddr <= AXIL_ADDR_W'(addr);
    arvalid <= 1'b1;
    cpl_event_valid <= 1'b1;
    cpl_event <= make_event(q, 1'b0, 0, clip);
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    cpl_event_valid <= 1'b0;
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    rready <= 1'b0;
    #1;
  endtask

  // Nothing is offered or taken during reset, judged from the first clock edge on
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  always @(negedge clk) begin
    if (clocked && !rst_n)
      check(!awready && !wready && !arready && !bvalid && !rvalid,
            "a valid or ready output is high during reset");
  end

  // INPUT_TIMEOUT moves only in the first cycle of the response to a write of it
  logic [23:0] timeout_before;
  logic bvalid_before;
  logic in_reset_before;
  logic [AXIL_ADDR_W-1:0] written_addr;
  int timeout_moves;
  initial timeout_moves = 0;
  always @(posedge clk) begin
    if (clocked && rst_n && !in_reset_before && input_timeout !== timeout_before) begin
      timeout_moves++;
      check(bvalid && !bvalid_before && written_addr == AXIL_ADDR_W'('h01C), $sformatf(
            "INPUT_TIMEOUT output moved from %0d to %0d outside the first cycle of its write response",
            timeout_before, input_timeout));
    end
    if (awvalid && awready) written_addr <= awaddr;
    timeout_before <= input_timeout;
    bvalid_before <= bvalid;
    in_reset_before <= !rst_n;
  end

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    logic [31:0] data;
    logic [1:0] resp;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("Host register test, seed %0d", seed);
    passed = 0;
    failed = 0;
    stall_pct = 30;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    cpl_event_valid = 1'b0;
    cpl_event = '0;
    llr_drop = 1'b0;
    bit_drop = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      dq_cons[q] = 16'($urandom);
      cq_prod[q] = 16'($urandom);
      busy[q] = 1'($urandom);
      qsts[q] = '{dq_cons: dq_cons[q], cq_prod: cq_prod[q], busy: busy[q]};
    end
    build_lists();
    model_reset();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Read in the first cycle after reset
    $display("[%0t] reset values", $time);
    reg_check('h000);
    foreach (all_addrs[i]) reg_check(all_addrs[i]);
    check_outputs();

    // Random writes with byte strobes, then a full read back
    $display("[%0t] random writes over %0d registers", $time, rw_addrs.size());
    for (int n = 0; n < 1500; n++) begin
      automatic int addr = rw_addrs[$urandom%rw_addrs.size()];
      automatic logic [31:0] value = $urandom;
      automatic logic [3:0] strb = chance(60) ? 4'hF : 4'($urandom);
      if (chance(5)) value = 0;
      if (chance(10)) value = $urandom % 16;
      reg_write(addr, value, strb);
      if (chance(30)) reg_check(addr);
    end
    foreach (all_addrs[i]) reg_check(all_addrs[i]);
    check_outputs();

    // Writes to read-only and unmapped addresses
    $display("[%0t] read-only and unmapped writes", $time);
    foreach (all_addrs[i]) begin
      logic [31:0] mask;
      automatic kind_e kind = kind_of(all_addrs[i], mask);
      if (kind == K_NONE || kind == K_RO_CONST || kind == K_STATUS || kind == K_RSVD) begin
        reg_write(all_addrs[i], $urandom, 4'hF);
      end
    end
    foreach (all_addrs[i]) reg_check(all_addrs[i]);
    check_outputs();

    // Completion events, interrupts and counters
    $display("[%0t] completion events", $time);
    reg_write('h014, 32'hF0F, 4'hF);
    for (int n = 0; n < 600; n++) begin
      pulse_event($urandom % 4, chance(30), $urandom % 13, $urandom);
      llr_drop <= chance(30);
      bit_drop <= chance(30);
      @(posedge clk);
      llr_drop <= 1'b0;
      bit_drop <= 1'b0;
      if (chance(10)) begin
        automatic int q = $urandom % 4;
        reg_write('h200 + 'h40 * q + 4 * ($urandom % 13), $urandom, 4'($urandom));
      end
      if (chance(10)) reg_write('h010, $urandom, 4'hF);
      if (chance(5)) reg_write('h014, $urandom, 4'hF);
      if (chance(5)) reg_write(chance(50) ? 'h024 : 'h028, 0, 4'($urandom));
      if (chance(10)) reg_check('h010);
      if (chance(10)) reg_check('h200 + 'h40 * ($urandom % 4) + 4 * ($urandom % 16));
      if (chance(10)) check_outputs();
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int i = 0; i < NUM_COUNTERS; i++) counter_check(q, i);
      for (int a = 'h30; a < 'h40; a += 4) reg_check('h200 + 'h40 * q + a);
    end
    reg_check('h024);
    reg_check('h028);
    reg_check('h010);
    check_outputs();

    // Clears that meet updates, and a hardware set that meets a software clear
    $display("[%0t] clears that meet updates", $time);
    for (int n = 0; n < 40; n++) begin
      automatic int q = $urandom % 4;
      automatic int status = (n % 2 == 1) ? 1 : 5 + n % 8;
      automatic logic encode = (n % 4 >= 2);
      automatic int stream = 3 + $urandom % 6;
      fork
        begin
          for (int c = 0; c < stream; c++) begin
            cpl_event_valid <= 1'b1;
            cpl_event <= make_event(q, encode, status, c + 1);
            llr_drop <= 1'b1;
            bit_drop <= chance(50);
            @(posedge clk);
          end
          cpl_event_valid <= 1'b0;
          llr_drop <= 1'b0;
          bit_drop <= 1'b0;
        end
        begin
          repeat ($urandom % 4) @(posedge clk);
          case (n % 3)
            0: reg_write('h200 + 'h40 * q + 4 * ($urandom % 13), 0, 4'hF);
            1: reg_write(chance(50) ? 'h024 : 'h028, 0, 4'hF);
            default: reg_write('h010, 32'hF0F, 4'hF);
          endcase
        end
      join
      repeat (2) @(posedge clk);
      for (int i = 0; i < NUM_COUNTERS; i++) counter_check(q, i);
      reg_check('h230 + 'h40 * q);
      reg_check('h024);
      reg_check('h028);
      reg_check('h010);
      check_outputs();
    end

    // Clip counter past 2^32 twice, with pair reads while it moves
    $display("[%0t] clip counter across the 32-bit boundary", $time);
    begin
      localparam int CROSS_EVENTS = 140_000;
      longint unsigned value;
      longint unsigned last_value;
      logic stream_done;
      reg_write(stat_addr(1, C_CLIPPED, 1'b0), 0, 4'hF);
      stream_done = 1'b0;
      last_value = 0;
      fork
        begin
          for (int n = 0; n < CROSS_EVENTS; n++) begin
            cpl_event_valid <= 1'b1;
            cpl_event <= make_event(1, 1'b0, 0, 65535);
            @(posedge clk);
          end
          cpl_event_valid <= 1'b0;
          stream_done = 1'b1;
        end
        begin
          while (!stream_done) begin
            counter_check(1, C_CLIPPED);
            read_pair(stat_addr(1, C_CLIPPED, 1'b0), stat_addr(1, C_CLIPPED, 1'b1), value);
            check(value >= last_value && value <= 64'(CROSS_EVENTS) * 65535, $sformatf(
                  "clip counter read %h after %h", value, last_value));
            last_value = value;
            repeat ($urandom % 50) @(posedge clk);
          end
        end
      join
      @(posedge clk);
      read_pair(stat_addr(1, C_CLIPPED, 1'b0), stat_addr(1, C_CLIPPED, 1'b1), value);
      check(value == 64'(CROSS_EVENTS) * 65535, $sformatf(
            "clip counter %h after %0d full counts, expected %h", value, CROSS_EVENTS,
            64'(CROSS_EVENTS) * 65535));
      counter_check(1, C_CLIPPED);
    end

    // The shadow holds the high word of the low-word read, with the carry still in flight
    $display("[%0t] low and high word latching", $time);
    begin
      logic [31:0] data;
      logic [ 1:0] resp;
      reg_write(stat_addr(3, C_CLIPPED, 1'b1), 0, 4'h0);
      pulse_events(3, 1'b0, 2, 65535, 65537);
      bus_read(stat_addr(3, C_CLIPPED, 1'b0), data, resp);
      check(data == 32'hFFFF_FFFF, $sformatf("clip low word %h before the carry", data));
      pulse_event(3, 1'b0, 1, 1);
      bus_read(stat_addr(3, C_CLIPPED, 1'b1), data, resp);
      check(data == 0, $sformatf("high word %h read after the carry, expected the shadow 0", data));
      bus_read(stat_addr(3, C_CLIPPED, 1'b1), data, resp);
      check(data == 0, "second high-word read changed the shadow");
      bus_read(stat_addr(3, C_CLIPPED, 1'b0), data, resp);
      bus_read(stat_addr(3, C_CLIPPED, 1'b1), data, resp);
      check(data == 1, $sformatf("high word %h after the carry, expected 1", data));

      // Take the low-word read in the cycle that carries into the high word
      reg_write(stat_addr(3, C_CLIPPED, 1'b0), 0, 4'hF);
      pulse_events(3, 1'b0, 0, 65535, 65537);
      read_with_event(stat_addr(3, C_CLIPPED, 1'b0), 3, 1, data);
      check(data == 0, $sformatf("low word %h read with the carry in flight, expected 0", data));
      bus_read(stat_addr(3, C_CLIPPED, 1'b1), data, resp);
      check(data == 1, $sformatf("high word %h read with the carry in flight, expected 1", data));

      // A clear leaves the shadow alone
      reg_write(stat_addr(3, C_CLIPPED, 1'b0), 0, 4'hF);
      bus_read(stat_addr(3, C_CLIPPED, 1'b1), data, resp);
      check(data == 1, $sformatf("clear changed the shadow to %h", data));
      counter_check(3, C_CLIPPED);
      check(read_expect == 0, "cleared counter reads non-zero");
    end

    // A clear and an update in the same cycle leave the update
    $display("[%0t] clear and update in one cycle", $time);
    begin
      longint unsigned value;
      pulse_events(2, 1'b0, 1, 100, 5);
      write_with_event(stat_addr(2, C_BLOCKS, 1'b0), 2, 1'b0, 1, 77, 1'b1, 1'b1);
      read_pair(stat_addr(2, C_BLOCKS, 1'b0), stat_addr(2, C_BLOCKS, 1'b1), value);
      check(value == 1, $sformatf("blocks %0d after a clear with an update, expected 1", value));
      pulse_events(2, 1'b0, 1, 100, 3);
      write_with_event(stat_addr(2, C_CLIPPED, 1'b1), 2, 1'b0, 1, 77, 1'b0, 1'b0);
      read_pair(stat_addr(2, C_CLIPPED, 1'b0), stat_addr(2, C_CLIPPED, 1'b1), value);
      check(value == 77, $sformatf("clipped %0d after a clear with an update, expected 77", value));
      pulse_event(2, 1'b1, 9, 0);
      write_with_event('h230 + 'h40 * 2, 2, 1'b0, 6, 0, 1'b0, 1'b0);
      reg_check('h230 + 'h40 * 2);
      check(read_expect == 32'h0000_0006, $sformatf(
            "last error %h after a clear with a new decode error, expected 0006", read_expect));
      for (int i = 0; i < NUM_COUNTERS; i++) counter_check(2, i);

      // Two drain events in one cycle count two, also with a clear in that cycle
      reg_write('h028, 0, 4'hF);
      for (int n = 0; n < 13; n++) begin
        llr_drop <= 1'b1;
        bit_drop <= (n < 10);
        @(posedge clk);
      end
      llr_drop <= 1'b0;
      bit_drop <= 1'b0;
      @(posedge clk);
      read_pair('h024, 'h028, value);
      check(value == 23, $sformatf("drop count %0d after 10 double and 3 single drains", value));
      write_with_event('h024, 0, 1'b0, 0, 0, 1'b1, 1'b1);
      read_pair('h024, 'h028, value);
      check(value == 2, $sformatf("drop count %0d after a clear with two drains", value));
    end

    // Other reads between the two drop count words leave the shadow of the low-word read
    $display("[%0t] drop count across the 32-bit boundary", $time);
    begin
      longint unsigned value;
      reg_write('h024, 0, 4'hF);
      repeat (2) @(posedge clk);

      // Preload the low word near its wrap, because 2^32 drains are too long to simulate. The
      // force spans one clock edge with no drain, so the counter keeps the value after release.
      @(negedge clk);
      force dut.u_stats.u_drop_counter.low = 32'hFFFF_FFF0;
      drops = 64'hFFFF_FFF0;
      @(negedge clk);
      release dut.u_stats.u_drop_counter.low;

      // Read the low word, then carry into the high word
      bus_read('h024, data, resp);
      check(data == 32'hFFFF_FFF0, $sformatf("drop count low word %h after the preload", data));
      for (int n = 0; n < 24; n++) begin
        llr_drop <= 1'b1;
        bit_drop <= (n < 8);
        @(posedge clk);
      end
      llr_drop <= 1'b0;
      bit_drop <= 1'b0;
      repeat (2) @(posedge clk);

      // Read other registers, then the high word
      reg_check('h000);
      reg_check('h010);
      reg_check('h02C);
      counter_check(0, C_CLIPPED);
      reg_check(stat_addr(1, C_BLOCKS, 1'b1));
      bus_read('h028, data, resp);
      check(data == 0, $sformatf(
            "drop count high word %h after other reads, expected 0 from the low-word read", data));
      reg_check('h028);
      bus_read('h028, data, resp);
      check(data == 0, $sformatf("second drop count high-word read gave %h, expected 0", data));

      // A new low-word read takes the carried high word
      read_pair('h024, 'h028, value);
      check(value == 64'h1_0000_0010, $sformatf(
            "drop count %h after 32 drains past 2^32 - 16, expected 100000010", value));
      reg_check('h024);
      reg_check('h028);
    end

    // A read and a write of one register accepted in the same cycle
    $display("[%0t] read and write in one cycle", $time);
    for (int n = 0; n < 60; n++) begin
      automatic int addr = rw_addrs[$urandom%rw_addrs.size()];
      logic [31:0] old_value;
      automatic logic [31:0] value = $urandom;
      logic seen_together;
      void'(model_read(addr, old_value));
      @(posedge clk);
      awaddr  <= AXIL_ADDR_W'(addr);
      awvalid <= 1'b1;
      wdata   <= value;
      wstrb   <= 4'hF;
      wvalid  <= 1'b1;
      araddr  <= AXIL_ADDR_W'(addr);
      arvalid <= 1'b1;
      @(posedge clk);
      seen_together = awready && wready && arready;
      void'(model_write(addr, value, 4'hF));
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b1;
      rready  <= 1'b1;
      fork
        begin
          do @(posedge clk); while (!bvalid);
          bready <= 1'b0;
        end
        begin
          do @(posedge clk); while (!rvalid);
          data = rdata;
          rready <= 1'b0;
        end
      join
      check(seen_together && data === old_value, $sformatf(
            "read of %h with a write in the same cycle: %h, expected old %h", addr, data, old_value
            ));
      reg_check(addr);
    end

    // Each INPUT_TIMEOUT write moves the output with its response, and a write of 0 does not
    $display("[%0t] INPUT_TIMEOUT writes", $time);
    begin
      int moves_before;
      logic [23:0] value;
      moves_before = timeout_moves;
      for (int n = 0; n < 12; n++) begin
        value = input_timeout + 24'(1 + $urandom % 5000);
        if (value == '0) value = 24'd1;
        reg_write('h01C, 32'(value), 4'hF);
        check(input_timeout === value, $sformatf(
              "INPUT_TIMEOUT output %0d after a write of %0d", input_timeout, value));
      end
      reg_write('h01C, 32'h0, 4'hF);
      check(input_timeout === value, "INPUT_TIMEOUT output after a write of 0");
      check(timeout_moves - moves_before == 12, $sformatf(
            "INPUT_TIMEOUT output moved %0d times for 12 writes", timeout_moves - moves_before));
      reg_check('h01C);
    end

    // Reset in mid-traffic, then an access in the first cycle after reset
    $display("[%0t] reset with a write open", $time);
    for (int n = 0; n < 5; n++) begin
      fork
        begin
          awaddr  <= 16'h0020;
          awvalid <= 1'b1;
          wdata   <= 32'h55;
          wstrb   <= 4'hF;
          wvalid  <= 1'b1;
          repeat (n) @(posedge clk);
          apply_reset();
          awvalid <= 1'b0;
          wvalid  <= 1'b0;
        end
      join
      reg_check('h020);
      reg_check('h018);
      check_outputs();
    end
    foreach (all_addrs[i]) reg_check(all_addrs[i]);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run after a fixed number of cycles; this is the test's verdict, not a wall-clock limit
  localparam int WATCHDOG_CYCLES = 1_200_000;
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
