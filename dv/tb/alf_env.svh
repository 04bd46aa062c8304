// Test environment and tests

class alf_env;
  ctl_vif_t ctl;
  alf_cfg_t cfg;
  alf_axil_drv axil;
  alf_axi_mem mem;
  alf_llr_src src;
  alf_scoreboard sb;
  alf_host host;
  alf_port_mon port_mon;
  string test_name = "smoke";
  int seed = 1;
  int jobs = 150;
  int drop_expected;
  bit check_drops;
  bit check_counters = 1'b1;
  longint unsigned drop_count;

  // Rate entries 4 to 7 of the programmed sets repeat their values
  bit rep_rates;

  function new(ctl_vif_t ctl, axil_vif_t axil_vif, axi_vif_t axi_vif, stream_vif_t stream_vif,
               alf_cfg_t cfg);
    this.ctl = ctl;
    this.cfg = cfg;
    axil = new(axil_vif);
    mem = new(axi_vif, int'(cfg.num_engines));
    src = new(stream_vif);
    bits = new(stream_vif);
    cod = new(stream_vif, bits);
    sbx = new(mem, int'(cfg.num_lanes), int'(cfg.num_engines));
    sb = sbx;
    hx = new(axil, mem, src, sbx, cfg, bits, cod);
    host = hx;
    port_mon = new(axi_vif, stream_vif);
    sb.port_mon = port_mon;
    src.port_mon = port_mon;
    bits.port_mon = port_mon;
    alf_tb_cov::get().attach(axi_vif, stream_vif, axil_vif, sb);
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge ctl.clk);
  endtask

  // Reset the block and the models with it
  task reset_dut(int cycles = 8);
    host.stop_polling();
    @(negedge ctl.clk);
    alf_tb_cov::get().reset_asserted();
    ctl.rst_n <= 1'b0;
    repeat (cycles) @(posedge ctl.clk);
    sb.abandon_all();
    mem.clear_errors();
    @(negedge ctl.clk);
    ctl.rst_n <= 1'b1;
  endtask

  // Parameter set with the reference rate entries
  function pset_t make_pset(int p, int s0, int s1, int s2, int s3, int crc_len,
                            int unsigned crc_poly, int ext_scale);
    pset_t ps;
    ps.valid = 1'b1;
    ps.p = p;
    ps.s[0] = s0;
    ps.s[1] = s1;
    ps.s[2] = s2;
    ps.s[3] = s3;
    ps.crc_len = crc_len;
    ps.crc_poly = crc_poly;
    ps.ext_scale = ext_scale;
    for (int r = 0; r < ALF_NUM_RATES; r++) begin
      ps.data_mask[r] = 'h0001;
      ps.parity_mask[r] = 'h0001;
      ps.period[r] = 1;
      ps.rep[r] = 1;
    end
    ps.data_mask[1] = 'h007E;
    ps.parity_mask[1] = 'h0083;
    ps.period[1] = 8;
    ps.data_mask[2] = 'hFEFE;
    ps.parity_mask[2] = 'h0005;
    ps.period[2] = 16;

    // Another 8/9 entry, without an empty phase
    ps.data_mask[3] = 'hFEFE;
    ps.parity_mask[3] = 'h0101;
    ps.period[3] = 16;

    // Repeated entries: R = 1/6, 1/9 and 1/12 on the 1/3 masks, and 8/27 on the 8/9 masks.
    // +rep_max=N lowers every REP to at most N, to run the repetition tests on a block
    // without repetition.
    if (rep_rates) begin
      int rep_max = 4;
      void'($value$plusargs("rep_max=%d", rep_max));
      ps.rep[4] = 2;
      ps.rep[5] = 3;
      ps.rep[6] = 4;
      ps.data_mask[7] = 'hFEFE;
      ps.parity_mask[7] = 'h0005;
      ps.period[7] = 16;
      ps.rep[7] = 3;
      for (int r = 4; r < ALF_NUM_RATES; r++) if (ps.rep[r] > rep_max) ps.rep[r] = rep_max;
    end
    return ps;
  endfunction

  task program_psets();
    pset_t ps;
    host.program_pset(0, make_pset(67, 3, 13, 27, 5, 16, 'h1021, 6));
    host.program_pset(1, make_pset(67, 3, 13, 27, 5, 0, 0, 6));
    host.program_pset(2, make_pset(9, 3, 13, 27, 5, 16, 'h1021, 6));
    host.program_pset(3, make_pset(9, 3, 13, 27, 6, 16, 'h1021, 6));
    host.program_pset(4, make_pset(67, 3, 13, 27, 5, 24, 'h864CFA, 6));
    ps = make_pset(67, 3, 13, 27, 5, 16, 'h1021, 6);
    ps.valid = 1'b0;
    host.program_pset(5, ps);
    host.program_pset(6, make_pset(3, 0, 0, 0, 0, 16, 'h1021, 6));
    host.program_pset(7, make_pset(67, 3, 13, 27, 5, 24, 'h864CFB, 5));
    ps = make_pset(67, 3, 13, 27, 5, 16, 'h1021, 6);
    ps.period[0] = 0;
    ps.period[1] = 17;
    ps.data_mask[2] = 'h00FE;
    ps.parity_mask[2] = 'h0000;
    ps.period[2] = 8;
    host.program_pset(8, ps);
    host.program_pset(9, make_pset(67, 3, 13, 27, 5, 25, 'h1021, 6));
    host.program_pset(10, make_pset(131, 3, 13, 27, 5, 16, 'h1021, 6));
    host.program_pset(11, make_pset(67, 3, 13, 27, 133, 16, 'h1021, 6));
    host.program_pset(12, make_pset(71, 0, 0, 0, 0, 8, 'h07, 4));
  endtask

  // Reset, program and enable every queue
  task bring_up(int dq_log2 = 4, int cq_log2 = 4);
    reset_dut();
    wait_cycles(4);
    host.set_epoch(int'($urandom_range(255)));
    program_psets();
    for (int q = 0; q < ALF_NUM_QUEUES; q++) host.setup_queue(q, dq_log2, cq_log2);
    for (int q = 0; q < ALF_NUM_QUEUES; q++) host.enable_queue(q, 1'b1);
    host.poll_enable = 1'b1;
    alf_log::note("block programmed and queues enabled");
  endtask

  // Wait until every submitted job has completed
  task wait_done(int max_cycles = -1);
    int waited = 0;
    if (max_cycles < 0) begin
      max_cycles = 20000;
      foreach (sb.expected[q])
      foreach (sb.expected[q][i])
      max_cycles += sb.expected[q][i].bound + 4000 + sb.expected[q][i].tx_len / 16 +
              2 * host.timeout_cycles;
    end
    while (sb.pending() > 0 && waited < max_cycles && !axil.dead) begin
      @(posedge ctl.clk);
      waited++;
      if (waited % 20000 == 0)
        alf_log::note(
            $sformatf(
            "waiting, %0d jobs pending, %0d completions so far", sb.pending(), sb.completions));
    end
    if (sb.pending() > 0) begin
      foreach (sb.expected[q])
      foreach (sb.expected[q][i])
      alf_log::fail({"no completion for ", sb.expected[q][i].describe()});
      foreach (sb.expected[q]) sb.expected[q].delete();
    end
    wait_cycles(50);
  endtask

  function alf_job job(int q, int k, int pset = 0, int rate = 0, int iters = 4, int mode = 0,
                       int snr_cdb = 300);
    alf_job j = host.new_job(q);
    j.k = k;
    j.pset = pset;
    j.rate = rate;
    j.max_iter = iters;
    j.mode = mode;
    j.snr_cdb = snr_cdb;
    return j;
  endfunction

  task expect_drops();
    int unsigned value;
    host.read_counter(ALF_REG_DROP_COUNT_LO, drop_count);
    alf_log::check(drop_count == src.packets_drained, $sformatf(
                   "DROP_COUNT %0d, expected %0d", drop_count, src.packets_drained));
  endtask

  // Tests

  task test_regs();
    int unsigned value;
    int resp;
    int unsigned expected;
    int unsigned bad_addr[$];
    reset_dut();
    wait_cycles(4);

    // Identity and reset values
    host.rd(ALF_REG_ID, value);
    alf_log::check(value == ALF_ID_VALUE, $sformatf("ID 0x%08h", value));
    host.rd(ALF_REG_CONFIG, value);
    expected = cfg.num_engines | (cfg.num_lanes << 8) | (cfg.k_max << 16);
    alf_log::check(value == expected, $sformatf("CONFIG 0x%08h, expected 0x%08h", value, expected));
    host.rd(ALF_REG_LEAD_TIME, value);
    alf_log::check(value == ALF_LEAD_TIME_RESET, $sformatf("LEAD_TIME reset %0d", value));
    host.rd(ALF_REG_INPUT_TIMEOUT, value);
    alf_log::check(value == ALF_INPUT_TIMEOUT_RESET, $sformatf("INPUT_TIMEOUT reset %0d", value));
    for (int unsigned a = ALF_REG_IRQ_STATUS; a <= ALF_REG_DROP_COUNT_HI; a += 4) begin
      if (a == ALF_REG_LEAD_TIME || a == ALF_REG_INPUT_TIMEOUT) continue;
      host.rd(a, value);
      alf_log::check(value == 0, $sformatf("register 0x%03h reset value 0x%08h", a, value));
    end
    for (int q = 0; q < ALF_NUM_QUEUES; q++)
      for (int unsigned r = 0; r < ALF_Q_STRIDE; r += 4) begin
        host.rd(alf_q_reg(q, r), value);
        expected = (r == ALF_Q_DQ_SIZE || r == ALF_Q_CQ_SIZE) ? 2 : 0;
        alf_log::check(value == expected, $sformatf(
                       "q%0d register 0x%02h reset value 0x%08h", q, r, value));
      end
    for (int q = 0; q < ALF_NUM_QUEUES; q++)
      for (int unsigned r = 0; r < ALF_STAT_STRIDE; r += 4) begin
        axil.read(alf_stat_reg(q, r), value, resp);
        alf_log::check(value == 0 && resp == 0, $sformatf(
                       "q%0d statistics 0x%02h reset value 0x%08h resp %0d", q, r, value, resp));
      end
    for (int n = 0; n < ALF_NUM_PSETS; n += 5) begin
      host.rd(alf_ps_reg(n, ALF_PS_CTRL), value);
      alf_log::check(value == 0, $sformatf("set %0d PS_CTRL reset value 0x%08h", n, value));
    end

    // Field widths and reserved bits
    host.wr(ALF_REG_IRQ_ENABLE, 'hFFFF_FFFF);
    host.rd(ALF_REG_IRQ_ENABLE, value);
    alf_log::check(value == 'h0F0F, $sformatf("IRQ_ENABLE holds 0x%08h", value));
    host.wr(ALF_REG_IRQ_ENABLE, 0);
    host.wr(ALF_REG_EPOCH, 'hFFFF_FFFF);
    host.rd(ALF_REG_EPOCH, value);
    alf_log::check(value == 'hFF, $sformatf("EPOCH holds 0x%08h", value));
    host.wr(ALF_REG_INPUT_TIMEOUT, 'hFFFF_FFFF);
    host.rd(ALF_REG_INPUT_TIMEOUT, value);
    alf_log::check(value == 'hFF_FFFF, $sformatf("INPUT_TIMEOUT holds 0x%08h", value));
    host.wr(ALF_REG_INPUT_TIMEOUT, 0);
    host.rd(ALF_REG_INPUT_TIMEOUT, value);
    alf_log::check(value == 'hFF_FFFF, $sformatf("INPUT_TIMEOUT after a write of 0: 0x%08h", value
                   ));
    host.wr(alf_q_reg(1, ALF_Q_DQ_BASE_LO), 'hFFFF_FFFF);
    host.rd(alf_q_reg(1, ALF_Q_DQ_BASE_LO), value);
    alf_log::check(value == 'hFFFF_FFC0, $sformatf("DQ_BASE_LO holds 0x%08h", value));
    host.wr(alf_q_reg(1, ALF_Q_CQ_SIZE), 5);
    host.rd(alf_q_reg(1, ALF_Q_CQ_SIZE), value);
    alf_log::check(value == 5, $sformatf("CQ_SIZE holds %0d", value));
    host.wr(alf_q_reg(2, ALF_Q_CTRL), 'hFFFF_FFFE);
    host.rd(alf_q_reg(2, ALF_Q_CTRL), value);
    alf_log::check(value == 0, $sformatf("Q_CTRL reserved bits read 0x%08h", value));
    host.wr(alf_ps_reg(3, ALF_PS_CTRL), 'hFFFF_FFFF);
    host.rd(alf_ps_reg(3, ALF_PS_CTRL), value);
    expected = ALF_PS_CTRL_VALID | ALF_PS_CTRL_CODE_MASK | ALF_PS_CTRL_EXT_SCALE_MASK |
        ALF_PS_CTRL_CRC_LEN_MASK;
    alf_log::check(value == expected, $sformatf(
                   "PS_CTRL holds 0x%08h, expected 0x%08h", value, expected));
    host.wr(alf_ps_reg(3, ALF_PS_CTRL), 0);
    host.wr(alf_ps_reg(3, ALF_PS_P), 'hFFFF_FFFF);
    host.rd(alf_ps_reg(3, ALF_PS_P), value);
    alf_log::check(value == 'h1FFF, $sformatf("PS_P holds 0x%08h", value));
    host.wr(alf_ps_reg(3, ALF_PS_CRC), 'hFFFF_FFFF);
    host.rd(alf_ps_reg(3, ALF_PS_CRC), value);
    alf_log::check(value == 'hFF_FFFF, $sformatf("PS_CRC holds 0x%08h", value));
    host.wr(alf_ps_reg(3, alf_ps_mask(7)), 'hFFFF_FFFF);
    host.rd(alf_ps_reg(3, alf_ps_mask(7)), value);
    alf_log::check(value == 'hFFFF_FFFF, $sformatf("PS_MASK(7) holds 0x%08h", value));
    host.wr(alf_ps_reg(3, alf_ps_per(7)), 'hFFFF_FFFF);
    host.rd(alf_ps_reg(3, alf_ps_per(7)), value);
    alf_log::check(value == (ALF_PS_PER_MASK | ALF_PS_PER_REP_MASK), $sformatf(
                   "PS_PER(7) holds 0x%08h", value));

    // Byte strobes
    host.wr(ALF_REG_LEAD_TIME, 'h1234);
    axil.write(ALF_REG_LEAD_TIME, 'hAAAA_BBCC, resp, 4'b0001);
    host.rd(ALF_REG_LEAD_TIME, value);
    alf_log::check(value == 'h12CC && resp == 0, $sformatf(
                   "LEAD_TIME after a byte write 0x%08h", value));

    // Read-only, write-to-clear and clear-on-write registers
    host.wr(ALF_REG_ID, 0);
    host.rd(ALF_REG_ID, value);
    alf_log::check(value == ALF_ID_VALUE, "ID ignores writes");
    host.wr(ALF_REG_IRQ_STATUS, 'hFFFF_FFFF);
    host.rd(ALF_REG_IRQ_STATUS, value);
    alf_log::check(value == 0, $sformatf("IRQ_STATUS after writing ones 0x%08h", value));
    host.wr(ALF_REG_DROP_COUNT_LO, 'h55);
    host.wr(ALF_REG_DROP_COUNT_HI, 'h55);
    host.read_counter(ALF_REG_DROP_COUNT_LO, drop_count);
    alf_log::check(drop_count == 0, $sformatf("DROP_COUNT after a write 0x%016h", drop_count));
    for (int unsigned r = 0; r < ALF_STAT_STRIDE; r += 4) begin
      host.wr(alf_stat_reg(0, r), 'h55);
      axil.read(alf_stat_reg(0, r), value, resp);
      alf_log::check(value == 0 && resp == 0, $sformatf(
                     "statistics 0x%02h after a write 0x%08h resp %0d", r, value, resp));
    end
    host.wr(alf_q_reg(0, 'h30), 'h55);
    host.rd(alf_q_reg(0, 'h30), value);
    alf_log::check(value == 0, $sformatf("reserved queue offset 0x30 after a write 0x%08h", value));

    // Addresses outside the map
    bad_addr = '{'h008, 'h00C, 'h02C, 'h0FC, 'h300, 'h800, 'h1020, 'h1800, 'hFFFC};
    foreach (bad_addr[i]) begin
      axil.read(bad_addr[i], value, resp);
      alf_log::check(resp == 2 && value == 0, $sformatf(
                     "read of unmapped 0x%04h gave resp %0d data 0x%08h", bad_addr[i], resp, value
                     ));
      axil.write(bad_addr[i], 'h1, resp);
      alf_log::check(resp == 2, $sformatf(
                     "write to unmapped 0x%04h gave resp %0d", bad_addr[i], resp));
    end

    // Read and write of one register together
    begin
      int wresp;
      int rresp;
      host.wr(ALF_REG_LEAD_TIME, 'h0100);
      for (int i = 0; i < 8; i++) begin
        axil.access(1'b1, ALF_REG_LEAD_TIME, 'h0200 + i, 4'hF, wresp, 1'b1, ALF_REG_LEAD_TIME,
                    value, rresp);
        if (axil.last_read_cycle <= axil.last_write_cycle)
          alf_log::check(value == 'h01FF + i || (i == 0 && value == 'h0100), $sformatf(
                         "read with a write in flight returned 0x%04h", value));
        else
          alf_log::check(value == 'h0200 + i, $sformatf(
                         "read after the write returned 0x%04h", value));
      end
    end
    host.wr(ALF_REG_LEAD_TIME, ALF_LEAD_TIME_RESET);
  endtask

  task test_smoke();
    alf_job j;
    int unsigned value;
    int waited;
    bring_up();
    host.wr(ALF_REG_IRQ_ENABLE, alf_irq_cpl(0) | alf_irq_err(0));
    j = job(0, 1024, 0, 0, 6, 0, 200);
    j.et = 1'b1;
    host.submit(j);
    waited = 0;
    while (!axil.vif.rst_n || !src.vif.irq) begin
      @(posedge ctl.clk);
      if (++waited > 30000) break;
    end
    alf_log::check(src.vif.irq, "irq rises after the first completion");
    wait_done();
    host.rd(ALF_REG_IRQ_STATUS, value);
    alf_log::check(value == alf_irq_cpl(0), $sformatf(
                   "IRQ_STATUS 0x%08h after one good block", value));
    host.wr(ALF_REG_IRQ_STATUS, value);
    host.rd(ALF_REG_IRQ_STATUS, value);
    wait_cycles(2);
    alf_log::check(value == 0 && !src.vif.irq, $sformatf("IRQ_STATUS 0x%08h after clearing", value
                   ));

    // Second block without CRC, then a failing one
    host.submit(job(0, 512, 1, 0, 3, 1));
    j = job(0, 512, 5);
    host.submit(j);
    wait_done();
    host.rd(ALF_REG_IRQ_STATUS, value);
    alf_log::check(value == (alf_irq_cpl(0) | alf_irq_err(0)), $sformatf(
                   "IRQ_STATUS 0x%08h after a failed descriptor", value));
    host.wr(ALF_REG_IRQ_STATUS, value);
  endtask

  task test_ship_smoke();
    alf_job jobs_sent[$];
    bit [15:0] engines_seen;
    bit [3:0] queues_seen;
    test_smoke();
    host.submit(job(1, 8192, 0, 3, 6, 0, 900));
    host.submit(job(2, 8192, 0, 0, 4, 0, 0));
    host.submit(job(3, 1024, 7, 1, 8, 0, 400));
    host.submit(job(0, 256, 0, 0, 2, 1));
    wait_done();

    // Enough long blocks at once that every engine takes some
    for (int i = 0; i < 12; i++) begin
      alf_job j = job(i % 4, i < 8 ? 8192 : 1024 * (i - 7), i % 3 == 2 ? 4 : 0, i % 4, 4, 0,
                      300 + 50 * i);
      jobs_sent.push_back(j);
      host.submit(j);
    end
    wait_done();
    engines_seen = '0;
    queues_seen  = '0;
    foreach (jobs_sent[i])
    if (jobs_sent[i].out_id >= 2 && decoded_status(jobs_sent[i].seen_status)) begin
      engines_seen[jobs_sent[i].out_id-2] = 1'b1;
      queues_seen[jobs_sent[i].q] = 1'b1;
    end
    alf_log::check(engines_seen == 16'((1 << cfg.num_engines) - 1) && queues_seen == 4'hF,
                   $sformatf("decoded blocks on engines 0x%04h and queues 0x%h", engines_seen,
                             queues_seen));
  endtask

  task test_masks();
    chandle model;
    bring_up();
    host.submit(job(0, 1024, 0, 1, 6, 0, 500));
    host.submit(job(0, 1024, 0, 2, 6, 0, 900));
    host.submit(job(1, 1024, 0, 3, 6, 0, 700));
    host.submit(job(1, 1024, 0, 3, 6, 0, 900));
    for (int r = 0; r < 4; r++) host.submit(job(1, 128, 2, r, 4, 0, 600));
    host.submit(job(2, 128, 2, 0, 8, 0, 0));
    host.submit(job(2, 2048, 0, 1, 4, 0, 400));
    model = alf_dpi_job_new(128, int'(cfg.num_lanes), 9, 3, 13, 27, 5, 1, 1, 1, 6, 'h1021, 16, 4, 0,
                            16);
    alf_log::check(alf_dpi_ilv_bijective(model) != 0,
                   "reference interleaver at K = 128 is a bijection");
    alf_dpi_job_free(model);
    wait_done();
  endtask

  task test_k_invalid();
    int bad_k[$];
    bring_up();
    bad_k = '{896, 1792, 7168, 8192 + 128, 100, 0, 64, 1000};
    foreach (bad_k[i]) host.submit(job(i % 4, bad_k[i]));
    host.submit(job(0, 1024));
    host.submit(job(3, 8192 - 128, 0, 2, 2, 1));
    wait_done();
  endtask

  task test_desc_checks();
    alf_job j;
    bring_up();
    j = job(0, 512);
    j.op = 0;
    host.submit(j);
    j = job(0, 512);
    j.op = ALF_OP_ENCODE;
    host.submit(j);
    j = job(0, 512);
    j.op = 3;
    host.submit(j);
    j = job(0, 512);
    j.ctrl_extra = 'h0000_0800;
    host.submit(j);
    j = job(0, 512);
    j.ctrl_extra = 'h8000_0000;
    host.submit(j);
    j = job(0, 512);
    j.block_extra = 'h0100_0000;
    host.submit(j);
    j = job(0, 512);
    j.word_0c = 'h10;
    host.submit(j);
    j = job(1, 512);
    j.tail_word[5] = 'h8000_0000;
    host.submit(j);
    j = job(1, 512);
    j.max_iter = 0;
    host.submit(j);
    j = job(1, 512);
    j.max_iter = 17;
    host.submit(j);
    j = job(1, 512);
    j.out_addr = host.alloc_buffer(1024) + 32;
    host.submit(j);
    j = job(1, 512);
    j.harq_combine = 1'b1;
    host.submit(j);
    j = job(2, 512);
    j.harq_store = 1'b1;
    host.submit(j);

    // Check order
    j = job(2, 896, 5);
    j.max_iter = 0;
    host.submit(j);
    host.submit(job(2, 896, 5));
    host.submit(job(2, 512, 5));
    host.submit(job(2, 512, 8, 0));
    host.submit(job(2, 512, 8, 1));
    host.submit(job(3, 512, 8, 2));
    host.submit(job(3, 512, 9));
    host.submit(job(3, 128, 10));
    host.submit(job(3, 128, 11));

    // Valid neighbours of the failing cases
    host.submit(job(3, 256, 10, 0, 2));
    host.submit(job(3, 256, 11, 0, 2));
    host.submit(job(0, 256, 8, 3, 2));
    j = job(0, 256, 0, 0, 16, 0, 0);
    j.harq_src = 64'h1234_0000;
    j.harq_dst = 64'h5678_0000;
    host.submit(j);
    wait_done();
  endtask

  task test_coprime();
    bring_up();
    host.submit(job(0, 1152, 6));
    host.submit(job(0, 1024, 6, 0, 4));
    host.submit(job(1, 1152, 0, 0, 4));
    wait_done();
  endtask

  task test_crc_dr3();
    alf_job j;
    alf_job erased[$];
    bring_up();
    host.submit(job(0, 1024, 4));
    for (int mode = 2; mode <= 5; mode++) begin
      j = job(0, 1024, 0, 0, 4, mode);
      j.et = 1'b1;
      host.submit(j);
      if (mode == 2) erased.push_back(j);
    end
    j = job(1, 1024, 7, 0, 4, 2);
    j.et = 1'b1;
    host.submit(j);
    erased.push_back(j);
    j = job(1, 512, 7, 3, 4, 2);
    host.submit(j);
    erased.push_back(j);
    wait_done();
    foreach (erased[i])
      alf_log::check(erased[i].seen_status >= 0 && erased[i].seen_status != ALF_ST_OK, $sformatf(
                     "erased block tag 0x%08h is not reported OK", erased[i].tag));
  endtask

  task test_et_repeat();
    alf_job first;
    alf_job again;
    first = job(0, 1024, 0, 0, 8, 0, 60);
    first.et = 1'b1;
    bring_up();
    host.submit(first);
    wait_done();
    again = job(0, 1024, 0, 0, 8, 0, 60);
    again.et = 1'b1;
    again.seed = first.seed;
    host.submit(again);
    wait_done();
    again = job(1, 1024, 1, 0, 5, 0, 60);
    again.et = 1'b1;
    again.seed = first.seed;
    host.submit(again);
    wait_done();
    alf_log::note("reset, then the same block first");
    bring_up();
    again = job(0, 1024, 0, 0, 8, 0, 60);
    again.et = 1'b1;
    again.seed = first.seed;
    host.submit(again);
    wait_done();
  endtask

  task test_ilv_collision();
    bring_up();
    host.submit(job(0, 1024, 3));
    host.submit(job(0, 1024, 0));
    host.submit(job(1, 128, 3));
    host.submit(job(1, 128, 2));
    wait_done();
  endtask

  task submit_fault(int q, fault_e fault, int amount, int k = 512);
    alf_job j = job(q, k, 0, 0, 3);
    j.fault = fault;
    j.fault_amount = amount;
    host.submit(j);
  endtask

  task test_input_short();
    bring_up();
    host.set_timeout(800);
    submit_fault(0, FAULT_SHORT, 100);
    host.submit(job(0, 512, 0, 0, 3));
    submit_fault(0, FAULT_SHORT, 1);
    host.submit(job(0, 512, 0, 2, 3));
    submit_fault(1, FAULT_SHORT, 64);
    host.submit(job(1, 1024, 1, 1, 3));
    wait_done();
  endtask

  task test_input_stall();
    bring_up();
    host.set_timeout(800);
    submit_fault(0, FAULT_STALL, 500);
    submit_fault(0, FAULT_STOP, 0);
    host.submit(job(0, 512, 0, 0, 3));
    submit_fault(1, FAULT_DELAY, 600);
    host.submit(job(1, 512, 0, 0, 3));
    wait_done();
  endtask

  task test_input_long();
    bring_up();
    host.set_timeout(800);
    submit_fault(0, FAULT_LONG, 1);
    host.submit(job(0, 512, 0, 0, 3));
    submit_fault(0, FAULT_LONG, 200);
    host.submit(job(0, 512, 0, 2, 3));
    wait_done();
  endtask

  task test_input_tuser_change();
    bring_up();
    host.set_timeout(1500);
    submit_fault(0, FAULT_CUT, 0);
    host.submit(job(0, 512, 0, 0, 3));
    host.submit(job(0, 512, 0, 1, 3));
    wait_done();
  endtask

  task test_input_mislabel();
    bring_up();
    host.set_timeout(1000);
    host.submit(job(0, 512, 0, 0, 3));
    submit_fault(0, FAULT_MISLABEL, 0);
    host.submit(job(0, 512, 0, 0, 3));
    host.submit(job(0, 1024, 1, 1, 3));
    wait_done();
    expect_drops();
  endtask

  task test_input_bad_check();
    bring_up();
    host.set_timeout(1000);
    submit_fault(0, FAULT_BAD_CHECK, 0);
    host.submit(job(0, 512, 0, 0, 3));
    host.submit(job(0, 512, 0, 2, 3));
    wait_done();
    expect_drops();
  endtask

  task test_input_skip();
    bring_up();
    host.set_timeout(1500);
    submit_fault(0, FAULT_SKIP, 0);
    host.submit(job(0, 512, 0, 0, 3));
    host.submit(job(1, 512, 0, 1, 3));
    wait_done();
    expect_drops();
  endtask

  task test_input_late();
    bring_up();
    host.set_timeout(900);
    submit_fault(0, FAULT_LATE, 0);
    host.submit(job(0, 512, 0, 0, 3));
    wait_done();
    expect_drops();
  endtask

  task test_input_unknown();
    bring_up();
    host.set_timeout(1500);
    src.inject_unknown(137, 300);
    src.inject_unknown(201, 64);
    host.submit(job(0, 512, 0, 0, 3));
    host.submit(job(2, 512, 0, 2, 3));
    wait_done();
    expect_drops();
  endtask

  task test_input_unanswered();
    bring_up();
    host.set_timeout(900);
    submit_fault(0, FAULT_UNANSWERED, 0);
    host.submit(job(0, 512, 0, 0, 3));
    wait_done();
    expect_drops();
  endtask

  // A short job must not wait behind an assigned long job that has not started
  task test_lead_time();
    alf_job long_job;
    bring_up();
    host.set_timeout(4000);
    long_job = job(0, 4096, 0, 0, 8, 0, 300);
    long_job.fault = FAULT_DELAY;
    long_job.fault_amount = 1500;
    host.submit(long_job);
    wait_cycles(400);
    for (int q = 1; q < 4; q++) host.submit(job(q, 256, 0, 0, 2));
    wait_done();
  endtask

  task test_dr1();
    alf_job j;
    bring_up(6, 6);
    host.set_timeout(1500);
    host.submit(job(0, 8192, 0, 0, 8, 0, 100));
    for (int i = 0; i < 40; i++) begin
      case (i % 8)
        0, 2, 5: host.submit(job(0, 128, 0, 0, 2, 0, 400));
        1: host.submit(job(0, 896));
        3: begin
          j = job(0, 128);
          j.max_iter = 0;
          host.submit(j);
        end
        4: host.submit(job(0, 128, 5));
        6: submit_fault(0, i % 16 == 6 ? FAULT_SHORT : FAULT_LONG, 10, 128);
        default: host.submit(job(0, 256, 3));
      endcase
    end
    wait_done();
  endtask

  task test_dr8();
    bring_up();
    mem.b_delay_min = 150;
    mem.b_delay_max = 400;
    for (int i = 0; i < 10; i++) host.submit(job(i % 2, 256 + 128 * (i % 3), i % 3 == 2 ? 5 : 0));
    wait_done();
  endtask

  task test_priority();
    alf_job long_job;
    int first;
    int order[$];
    int expected[$];
    bring_up();
    host.wr(ALF_REG_LEAD_TIME, 0);
    long_job = job(3, 4096, 0, 0, 8, 0, 300);
    host.submit(long_job);
    while (long_job.req_cycle < 0 && long_job.done_cycle < 0) @(posedge ctl.clk);
    first = src.req_log_queue.size();
    for (int q = 3; q >= 0; q--) begin
      host.submit(job(q, 256, 0, 0, 2));
      host.submit(job(q, 256, 1, 0, 2));
    end
    wait_done();
    for (int i = first; i < src.req_log_queue.size(); i++) order.push_back(src.req_log_queue[i]);
    expected = '{0, 0, 1, 1, 2, 2, 3, 3};
    alf_log::check(order == expected, $sformatf(
                   "dispatch order by queue %p, expected %p", order, expected));
    host.wr(ALF_REG_LEAD_TIME, ALF_LEAD_TIME_RESET);
  endtask

  task test_pset_rewrite();
    alf_job long_job;
    alf_job waiting;
    pset_t  ps;
    bring_up();
    host.wr(ALF_REG_LEAD_TIME, 0);
    long_job = job(0, 4096, 0, 0, 8, 0, 300);
    host.submit(long_job);
    while (long_job.req_cycle < 0 && long_job.done_cycle < 0) @(posedge ctl.clk);
    waiting = job(0, 1024, 1, 0, 4, 0, 150);
    host.submit(waiting);
    wait_cycles(3000);
    alf_log::check(waiting.req_cycle < 0 && waiting.fetch_cycle >= 0,
                   "descriptor fetched and waiting while its set is rewritten");
    host.invalidate_pset(1);
    wait_cycles(200);
    ps = make_pset(71, 0, 0, 0, 0, 8, 'h07, 3);
    ps.data_mask[0] = 'h0003;
    ps.parity_mask[0] = 'h0001;
    ps.period[0] = 2;
    host.program_pset(1, ps);
    waiting = job(0, 1024, 1, 0, 4, 0, 150);
    host.submit(waiting);
    while (waiting.fetch_cycle < 0 && waiting.done_cycle < 0) @(posedge ctl.clk);
    wait_cycles(300);
    host.invalidate_pset(1);
    host.submit(job(0, 1024, 1, 0, 4, 0, 150));
    wait_done();
    host.wr(ALF_REG_LEAD_TIME, ALF_LEAD_TIME_RESET);
  endtask

  task test_reset();
    int unsigned value;
    int wresp;
    int rresp;
    int stale_count;
    int new_epoch;
    bit ok;
    bring_up();
    host.set_timeout(3000);
    for (int i = 0; i < 3; i++) host.submit(job(i % 4, 1024, 0, i % 2, 4, 0, 300));
    while (sb.completions < 2) @(posedge ctl.clk);
    src.hold = 1'b1;
    for (int i = 0; i < 5; i++) host.submit(job(i % 4, 512, 0, 3 * (i % 2), 4, 0, 300));
    for (int i = 0; i < 3000 && src.reqs.size() < 2; i++) @(posedge ctl.clk);
    alf_log::note(
        $sformatf(
        "reset with %0d jobs pending and %0d requests unanswered", sb.pending(), src.reqs.size()));
    reset_dut(5);
    src.hold = 1'b0;
    check_counters = 1'b0;

    // Access every port from the first cycle after reset
    stale_count = src.stale.size();
    alf_log::check(stale_count > 0, $sformatf("%0d requests outstanding at reset", stale_count));
    src.inject_stale();
    mem.set_backpressure(100);
    new_epoch = (host.epoch + 17) & 'hFF;
    fork
      axil.access(1'b1, ALF_REG_EPOCH, new_epoch, 4'hF, wresp, 1'b1, ALF_REG_ID, value, rresp);
      src.send_bit_beat(ok);
    join
    alf_log::check(
        wresp == 0 && rresp == 0 && value == ALF_ID_VALUE, $sformatf(
        "first register access after reset: write %0d, read %0d data 0x%08h", wresp, rresp, value));
    alf_log::check(ok, "bit stream beat accepted after reset");
    host.epoch = new_epoch;
    src.epoch  = new_epoch;
    bits.epoch = new_epoch;
    while (src.inject_q.size() > 0 || src.busy) @(posedge ctl.clk);
    wait_cycles(20);

    // The bit-stream beat has no job either, and the drop counter counts both streams
    host.read_counter(ALF_REG_DROP_COUNT_LO, drop_count);
    alf_log::check(drop_count == stale_count + 1, $sformatf(
                   "DROP_COUNT %0d after %0d LLR packets of the old epoch and one bit-stream beat",
                   drop_count, stale_count));
    src.packets_drained = 0;
    host.wr(ALF_REG_DROP_COUNT_LO, 0);
    mem.set_backpressure(70);

    // Program again and decode
    program_psets();
    for (int q = 0; q < ALF_NUM_QUEUES; q++) host.setup_queue(q, 4, 4);
    for (int q = 0; q < ALF_NUM_QUEUES; q++) host.enable_queue(q, 1'b1);
    host.poll_enable = 1'b1;
    for (int i = 0; i < 6; i++) host.submit(job(i % 4, 512, 0, i % 4, 4, 0, 300));
    wait_done();
    check_counters = 1'b1;
  endtask

  task test_bus_error();
    alf_job j;
    int unsigned value;
    bring_up();
    host.wr(ALF_REG_IRQ_ENABLE, 'h0F0F);
    host.submit(job(0, 512));
    j = job(0, 512);
    j.read_error = 1'b1;
    host.submit(j);
    host.submit(job(0, 512));
    j = job(1, 1024, 0, 1);
    j.out_error = 1'b1;
    host.submit(j);
    host.submit(job(1, 512));
    wait_done();
    host.rd(ALF_REG_IRQ_STATUS, value);
    alf_log::check((value & 'h0303) == 'h0303, $sformatf("IRQ_STATUS 0x%08h after bus errors", value
                   ));
    host.wr(ALF_REG_IRQ_STATUS, value);

    // Record write that fails
    sb.cq_error_slot[2][host.cq_cons[2]] = 1'b1;
    mem.add_write_error(host.cq_base[2] + 64 * longint'(host.cq_cons[2]),
                        host.cq_base[2] + 64 * longint'(host.cq_cons[2]) + 64);
    host.submit(job(2, 512));
    host.submit(job(2, 512));
    wait_done();
    alf_log::check(sb.errors[2] == 1 && sb.last_error[2] == ALF_ST_BUS_ERROR, $sformatf(
                   "q2 expects %0d decode errors, last 0x%04h", sb.errors[2], sb.last_error[2]));
    host.check_counters(2);

    // Clear by a write to either word
    host.wr(alf_stat_reg(2, ALF_STAT_DEC_ERRORS + ALF_STAT_HI), 'h1);
    host.wr(alf_stat_reg(2, ALF_STAT_LAST_ERROR), 'h0);
    host.wr(alf_stat_reg(0, ALF_STAT_BLOCKS), 'h0);
    sb.errors[2] = 0;
    sb.last_error[2] = 0;
    sb.blocks[0] = 0;
    for (int q = 0; q < ALF_NUM_QUEUES; q++) host.check_counters(q);
  endtask

  // Random mix of well-formed and malformed jobs
  function alf_job random_job();
    alf_job j;
    int q = int'($urandom_range(3));
    int kind = int'($urandom_range(99));
    int k = 128 * int'($urandom_range(16, 1));
    if (k % 7 == 0) k += 128;
    j = job(
        q,
        k,
        0,
        int'($urandom_range(
            2
        )),
        int'($urandom_range(
            8, 1
        )),
        0,
        int'($urandom_range(
            700, 0))
    );
    j.pset = (kind % 3 == 0) ? 1 : ((kind % 3 == 1) ? 0 : 7);
    j.et = $urandom_range(1);
    j.llr_scale = int'($urandom_range(40, 4));
    if (kind < 60) begin
      if ($urandom_range(9) == 0) j.mode = int'($urandom_range(5, 1));
    end else if (kind < 64) j.op = int'($urandom_range(15));
    else if (kind < 67) j.ctrl_extra = 32'(1) << $urandom_range(31, 21);
    else if (kind < 69) j.max_iter = $urandom_range(1) ? 0 : int'($urandom_range(31, 17));
    else if (kind < 72) j.k = 128 * 7 * int'($urandom_range(9, 1));
    else if (kind < 74) j.k = int'($urandom_range(8191));
    else if (kind < 77) j.pset = 4 + int'($urandom_range(1)) * 4 + int'($urandom_range(1));
    else if (kind < 79) j.pset = 3;
    else if (kind < 82) begin
      j.fault = FAULT_SHORT;
      j.fault_amount = int'($urandom_range(200, 1));
    end else if (kind < 85) begin
      j.fault = FAULT_LONG;
      j.fault_amount = int'($urandom_range(100, 1));
    end else if (kind < 87) j.fault = FAULT_STOP;
    else if (kind < 89) j.fault = FAULT_MISLABEL;
    else if (kind < 91) j.fault = FAULT_BAD_CHECK;
    else if (kind < 93) j.fault = FAULT_SKIP;
    else if (kind < 94) j.fault = FAULT_LATE;
    else if (kind < 95) j.fault = FAULT_UNANSWERED;
    else if (kind < 98) begin
      j.fault = FAULT_STALL;
      j.fault_amount = int'($urandom_range(300, 1));
    end else begin
      j.fault = FAULT_DELAY;
      j.fault_amount = int'($urandom_range(300, 1));
    end
    return j;
  endfunction

  task test_random();
    bring_up(5, 5);
    host.set_timeout(700);
    for (int i = 0; i < jobs; i++) begin
      host.submit(random_job());
      if ($urandom_range(9) == 0) wait_cycles(int'($urandom_range(2000)));
      if (i % 50 == 49)
        alf_log::note($sformatf("%0d jobs submitted, %0d completed", i + 1, sb.completions));
    end
    wait_done();
    alf_log::note($sformatf(
                  "smallest latency margin %0d cycles, %0d reads outstanding at most",
                  sb.latency_slack_min,
                  mem.max_reads_outstanding
                  ));
  endtask

  // Full-rate K = 8,192 blocks at R = 8/9 behind a 200-cycle memory, timed by record offers.
  // HARQ jobs read their source and write their destination in the given formats. Duo-binary
  // blocks run on their own set. Duo-binary HARQ and a block size other than 8,192 are reported
  // without a target.
  task test_throughput(bit harq = 1'b0, int b_latency = 0, int src_format = 0, int dst_format = 0,
                       bit duo = 1'b0, int k = 8192);
    int total = 24;
    int first = 4;
    int last = 20;
    int pset = 0;
    longint start_cycle;
    longint end_cycle;
    real bits_per_cycle;
    real gbps;
    int decoded = 0;
    bit target = k == 8192 && !(duo && harq);
    alf_job sent[$];
    string name = harq ? "decode throughput with HARQ combine and store" : "decode throughput";
    if (duo) name = {"duo-binary ", name};
    if (k != 8192) name = $sformatf("%s at K = %0d", name, k);
    if (b_latency > 0) name = $sformatf("%s, %0d-cycle write responses", name, b_latency);
    if (harq && (src_format != 0 || dst_format != 0))
      name = $sformatf("%s, %0d-bit source and %0d-bit destination", name,
                       src_format == 1 ? 4 : 8, dst_format == 1 ? 4 : 8);
    bring_up(5, 5);
    if (duo) begin
      program_duo_psets();
      pset = DUO_SET;
    end
    mem.read_latency = 200;
    mem.set_backpressure(100);
    mem.b_delay_min = b_latency;
    mem.b_delay_max = b_latency;
    src.valid_pct = 100;
    src.req_ready_pct = 100;
    for (int i = 0; i < total; i++) begin
      alf_job j = job(0, k, pset, 2, 6, 0, 900);
      j.et = 1'b0;

      // Combine with an all-zero earlier transmission, so every job still decodes
      if (harq) begin
        j.harq_combine = 1'b1;
        j.harq_src = hx.alloc_harq();
        hx.harq_prefill(j.harq_src, 1, k, pset, 1, 0, -1, src_format, host.psets[pset].code);
        j.harq_store = 1'b1;
        j.harq_dst = hx.alloc_harq();
        j.harq_fmt = dst_format == 1;
      end
      host.submit(j);
      sent.push_back(j);
    end
    wait_done();
    foreach (sent[i]) if (decoded_status(sent[i].seen_status)) decoded++;
    if (sb.cpl_cycles.size() < last || decoded < total) begin
      alf_log::fail($sformatf("%s not measured, %0d of %0d jobs completed and %0d decoded", name,
                              sb.cpl_cycles.size(), total, decoded));
      return;
    end
    start_cycle = sb.cpl_cycles[first-1];
    end_cycle = sb.cpl_cycles[last-1];
    bits_per_cycle = real'((last - first) * k) / real'(end_cycle - start_cycle);
    gbps = bits_per_cycle * 0.533;
    if (!target) begin
      alf_log::note($sformatf(
                    "%s: %0d blocks in %0d cycles, %.2f bits per cycle, %.2f Gb/s at 533 MHz (reported)",
                    name, last - first, end_cycle - start_cycle, bits_per_cycle, gbps));
      return;
    end
    alf_log::note($sformatf(
                  "%s: %0d blocks in %0d cycles, %.2f bits per cycle, %.2f Gb/s at 533 MHz (target 9)",
                  name, last - first, end_cycle - start_cycle, bits_per_cycle, gbps));
    alf_log::check(gbps >= 9.0, $sformatf("%s %.2f Gb/s against 9 Gb/s", name, gbps));
  endtask

  // Cycle limit of each test, from its own length
  function longint watchdog_cycles();
    case (test_name)
      "campaign", "random": return 300_000 + longint'(jobs) * 6_000;
      "throughput", "throughput_harq", "throughput_harq_bresp", "throughput_harq4",
          "throughput_harq_8to4", "throughput_rep2", "throughput_rep4":
      return 400_000;
      "ship_smoke": return 600_000;
      "duo_closed_loop", "duo_alternate", "duo_checks": return 1_000_000;
      default: return 400_000;
    endcase
  endfunction

  task watchdog();
    longint limit = watchdog_cycles();
    void'($value$plusargs("max_cycles=%d", limit));
    while (longint'(now_cycle) < limit) wait_cycles(1000);
    alf_log::fail($sformatf("watchdog: test %s still running after %0d cycles, %0d jobs pending",
                            test_name, limit, sb.pending()));
    sb.report_latency();
    alf_log::summary();
    $finish;
  endtask

`include "alf_tests_enc.svh"
`include "alf_tests_harq.svh"
`include "alf_tests_cov.svh"
`include "alf_tests_match.svh"
`include "alf_tests_review.svh"
`include "alf_tests_rep.svh"
`include "alf_tests_gate.svh"
`include "alf_tests_duo.svh"
`include "alf_tests_radix8.svh"

  // Compare the header's check word and TUSER helpers with the interface rule
  function void check_header_words();
    int epochs[4] = '{'h00, 'h20, 'h21, 'hFF};
    int numbers[6] = '{0, 1, 255, 256, 'h0103, 'hFFFF};
    int mismatches = 0;
    foreach (epochs[e])
      foreach (numbers[n]) begin
        int arg = (epochs[e] << 16) | numbers[n];
        int check = check_word_of(epochs[e], numbers[n]);
        if (alf_regs_c_value("alf_check_word", arg) != longint'(check) ||
            alf_regs_c_value("alf_tuser", arg) != longint'(stream_user(numbers[n] & 'hFF, check)))
          mismatches++;
      end
    alf_log::check(mismatches == 0, $sformatf(
                   "header check word and TUSER agree with the interface for %0d of %0d cases",
                   $size(epochs) * $size(numbers) - mismatches, $size(epochs) * $size(numbers)));
  endfunction

  // Test selection
  task run();
    ctl.rst_n <= 1'b0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("jobs=%d", jobs));
    void'($urandom(seed));
    alf_log::note($sformatf(
                  "test %s, seed %0d, %0d engines of %0d lanes",
                  test_name,
                  seed,
                  cfg.num_engines,
                  cfg.num_lanes
                  ));
    alf_log::check(alf_regs_check() == 0, "register header and mirror agree");
    check_header_words();
    axil.idle();
    fork
      mem.run();
      port_mon.run();
      alf_tb_cov::get().run();
      src.run();
      bits.run();
      cod.run();
      host.poll_loop();
      watchdog();
    join_none
    wait_cycles(3);
    case (test_name)
      "idle": wait_cycles(100000);
      "regs": test_regs();
      "smoke": test_smoke();
      "ship_smoke": test_ship_smoke();
      "masks": test_masks();
      "k_invalid": test_k_invalid();
      "desc_checks": test_desc_checks();
      "p_not_coprime": test_coprime();
      "dr3_crc_poly": test_crc_dr3();
      "dr6_et": test_et_repeat();
      "ilv_collision": test_ilv_collision();
      "input_short": test_input_short();
      "input_stall": test_input_stall();
      "input_long": test_input_long();
      "input_tuser_change": test_input_tuser_change();
      "input_mislabel": test_input_mislabel();
      "input_bad_check": test_input_bad_check();
      "input_skip": test_input_skip();
      "input_late": test_input_late();
      "input_unknown": test_input_unknown();
      "input_unanswered": test_input_unanswered();
      "lead_time": test_lead_time();
      "dr1_reorder": test_dr1();
      "dr8_slow_bresp": test_dr8();
      "priority": test_priority();
      "pset_rewrite": test_pset_rewrite();
      "reset_traffic": test_reset();
      "bus_error": test_bus_error();
      "random": test_random();
      "throughput": test_throughput();
      "throughput_harq": test_throughput(1'b1);
      "throughput_harq4": test_throughput(1'b1, 0, 1, 1);
      "throughput_harq_8to4": test_throughput(1'b1, 0, 0, 1);
      "throughput_harq_bresp": begin
        int b_latency = 200;
        void'($value$plusargs("b_latency=%d", b_latency));
        test_throughput(1'b1, b_latency);
      end
      "campaign": begin
        alf_campaign campaign = new(this);
        campaign.run();
      end
      default: begin
        bit found;
        run_codec_test(found);
        if (!found) run_cov_test(found);
        if (!found) run_match_test(found);
        if (!found) run_review_test(found);
        if (!found) run_rep_test(found);
        if (!found) run_gate_test(found);
        if (!found) run_harq_format_test(found);
        if (!found) run_duo_test(found);
        if (!found) run_radix8_test(found);
        if (!found) alf_log::fail({"unknown test ", test_name});
      end
    endcase

    // Counters of every queue once traffic has stopped
    if (check_counters && test_name != "regs" && axil.vif.rst_n) begin
      host.stop_polling();
      for (int q = 0; q < ALF_NUM_QUEUES; q++) host.check_counters(q);
    end
    alf_log::note($sformatf(
                  "%0d completions, %0d requests, %0d bus reads, %0d bus writes",
                  sb.completions,
                  src.requests_total,
                  mem.reads_total,
                  mem.writes_total
                  ));
    sb.report_latency();
    alf_log::summary();
  endtask
endclass
