// Encoder tests, included in alf_env

  alf_bit_src bits;
  alf_cod_sink cod;
  alf_host_ext hx;
  alf_sb_harq sbx;

  function alf_job enc_job(int q, int k, int pset = 0, int rate = 0);
    alf_job j = job(q, k, pset, rate, 1);
    j.op = ALF_OP_ENCODE;
    return j;
  endfunction

  task submit_enc_fault(int q, fault_e fault, int amount, int k = 1024, int rate = 0);
    alf_job j = enc_job(q, k, 0, rate);
    j.fault = fault;
    j.fault_amount = amount;
    host.submit(j);
  endtask

  task set_timeout_all(int cycles);
    host.set_timeout(cycles);
    bits.timeout_cycles = cycles;
  endtask

  // DROP_COUNT counts drained packets of both streams
  task expect_all_drops();
    int unsigned value;
    host.read_counter(ALF_REG_DROP_COUNT_LO, drop_count);
    alf_log::check(drop_count == src.packets_drained + bits.packets_drained, $sformatf(
                   "DROP_COUNT %0d, expected %0d LLR and %0d bit-stream packets",
                   drop_count,
                   src.packets_drained,
                   bits.packets_drained
                   ));
  endtask

  task finish_enc();
    wait_done();
    cod.final_check();
    alf_log::note($sformatf(
                  "%0d coded beats checked, %0d bit-stream beats sent", cod.beats_total,
                  bits.beats_sent));
  endtask

  // Reset while traffic runs, then use the ports in the first cycle after it
  task reset_and_touch(output int drops);
    int unsigned value;
    int wresp;
    int rresp;
    int new_epoch;
    bit ok;
    reset_dut(5);
    bits.abandon();
    cod.abandon();
    check_counters = 1'b0;
    new_epoch = (host.epoch + 29) & 'hFF;
    bits.valid_pct = 100;
    fork
      axil.access(1'b1, ALF_REG_EPOCH, new_epoch, 4'hF, wresp, 1'b1, ALF_REG_ID, value, rresp);
      bits.send_packet(int'($urandom_range(255)), 0, null, 1, 1'b1, -1, 0, ok);
    join
    bits.valid_pct = 80;
    alf_log::check(
        wresp == 0 && rresp == 0 && value == ALF_ID_VALUE, $sformatf(
        "first register access after reset: write %0d, read %0d data 0x%08h", wresp, rresp, value));
    alf_log::check(ok, "bit-stream beat accepted after reset");
    host.epoch = new_epoch;
    src.epoch  = new_epoch;
    bits.epoch = new_epoch;
    drops = 1;
  endtask

  // Program the block again after a reset, without another reset
  task reprogram();
    program_psets();
    for (int q = 0; q < ALF_NUM_QUEUES; q++) host.setup_queue(q, 4, 4);
    for (int q = 0; q < ALF_NUM_QUEUES; q++) host.enable_queue(q, 1'b1);
    host.poll_enable = 1'b1;
  endtask

  task test_enc_mixed();
    int sizes[$] = '{128, 1024, 256, 2048, 512, 640, 384, 1280};
    bring_up();
    for (int i = 0; i < 24; i++) begin
      int q = i % 4;
      if (i % 3 != 2) host.submit(enc_job(q, sizes[i%8], i % 5 == 0 ? 2 : 0, (i / 2) % 4));
      else host.submit(job(q, 512, 0, (i / 3) % 4, 3, 0, 500));
    end
    finish_enc();
  endtask

  // Encoder output through the model channel into a later decode job
  task test_enc_closed_loop();
    alf_job e;
    alf_job d;
    int scales[3] = '{4, 8, 8};
    int snr[3] = '{600, 800, 1100};
    bring_up();
    for (int r = 0; r < 3; r++) begin
      int errors;
      e = enc_job(r, 1024, 0, r);
      hx.info_seed[e.tag] = 4000 + r;
      host.submit(e);
      wait_done();
      d = job(r, 1024, 0, r, 6, 0, snr[r]);
      d.llr_scale = scales[r];
      hx.info_seed[d.tag] = 4000 + r;
      host.submit(d);
      wait_done();
      errors = 0;
      for (int i = 0; i < 1024; i++)
        if (d.hd_bytes[i/8][i%8] != alf_dpi_enc_bit(hx.enc_models[e.tag], i)) errors++;
      alf_log::check(e.seen_status == ALF_ST_OK && d.seen_status == ALF_ST_OK && errors == 0,
                     $sformatf(
                     "rate %0d closed loop: encode status %0d, decode status %0d, %0d bits differ",
                     r,
                     e.seen_status,
                     d.seen_status,
                     errors
                     ));
    end
    cod.final_check();
  endtask

  // Coded lengths that fill whole 128-bit beats, with and without backpressure
  task test_enc_full_beats();
    int sizes[2] = '{8192, 1024};
    bring_up();
    for (int pass = 0; pass < 2; pass++) begin
      cod.ready_pct = pass == 0 ? 100 : 40;
      foreach (sizes[n])
        for (int rate = 0; rate < 3; rate++) host.submit(enc_job((n * 3 + rate) % 4, sizes[n], 0, rate));
      wait_done();
    end
    finish_enc();
  endtask

  task test_enc_stall();
    bring_up();
    set_timeout_all(800);
    submit_enc_fault(0, FAULT_STALL, 500);
    submit_enc_fault(0, FAULT_DELAY, 600, 512);
    submit_enc_fault(1, FAULT_STOP, 0, 1024);
    host.submit(enc_job(1, 512));
    host.submit(job(0, 512, 0, 0, 3));
    submit_enc_fault(2, FAULT_UNANSWERED, 0, 512);
    host.submit(job(2, 512, 0, 1, 3));
    host.submit(enc_job(2, 256, 0, 2));
    finish_enc();
  endtask

  task test_enc_tuser_change();
    bring_up();
    set_timeout_all(1500);
    submit_enc_fault(0, FAULT_CUT, 0);
    host.submit(enc_job(0, 512, 0, 1));
    submit_enc_fault(2, FAULT_CUT, 0, 256, 2);
    host.submit(enc_job(2, 256));
    finish_enc();
    expect_all_drops();
  endtask

  task test_enc_mislabel();
    bring_up();
    set_timeout_all(1000);
    host.submit(enc_job(0, 512));
    submit_enc_fault(0, FAULT_MISLABEL, 0, 512);
    host.submit(enc_job(0, 512, 0, 2));
    submit_enc_fault(1, FAULT_BAD_CHECK, 0, 512);
    host.submit(enc_job(1, 1024, 0, 1));
    submit_enc_fault(3, FAULT_SKIP, 0, 512);
    host.submit(enc_job(3, 512, 0, 3));
    finish_enc();
    expect_all_drops();
  endtask

  task test_enc_unknown();
    bring_up();
    set_timeout_all(1500);
    bits.inject_unknown(137, 5);
    bits.inject_unknown(201, 1);
    host.submit(enc_job(0, 512));
    host.submit(enc_job(2, 1024, 0, 2));
    wait_done();
    bits.inject_unknown(17, 40);
    host.submit(enc_job(1, 256));
    finish_enc();
    expect_all_drops();
  endtask

  task test_enc_short();
    bring_up();
    set_timeout_all(800);
    submit_enc_fault(0, FAULT_SHORT, 1);
    host.submit(enc_job(0, 512));
    submit_enc_fault(0, FAULT_SHORT, 7);
    submit_enc_fault(1, FAULT_SHORT, 100, 2048);
    host.submit(enc_job(1, 1024, 0, 2));
    finish_enc();
  endtask

  task test_enc_long();
    bring_up();
    set_timeout_all(800);
    submit_enc_fault(0, FAULT_LONG, 1);
    host.submit(enc_job(0, 512));
    submit_enc_fault(0, FAULT_LONG, 20, 256);
    host.submit(enc_job(3, 1024, 0, 1));
    finish_enc();
  endtask

  task test_enc_backpressure();
    bring_up();
    cod.ready_pct = 25;
    bits.valid_pct = 50;
    bits.req_ready_pct = 30;
    mem.set_backpressure(50);
    for (int i = 0; i < 10; i++) begin
      host.submit(enc_job(i % 4, 512 + 128 * (i % 4), 0, i % 4));
      if (i % 4 == 3) host.submit(job(i % 4, 512, 0, 1, 3, 0, 500));
    end
    wait_done();

    // Hold the coded stream for a while, then let it go
    cod.ready_pct = 0;
    for (int i = 0; i < 4; i++) host.submit(enc_job(i, 1024, 0, 0));
    wait_cycles(3000);
    cod.ready_pct = 60;
    finish_enc();
  endtask

  task test_enc_reset();
    int drops;
    int unsigned value;
    int waited;
    bring_up();
    set_timeout_all(3000);
    for (int i = 0; i < 4; i++) host.submit(enc_job(i, 4096, 0, 0));
    waited = 0;
    while (cod.beats_total < 10 && waited < 40000) begin
      @(posedge ctl.clk);
      waited++;
    end
    alf_log::check(cod.beats_total >= 10, $sformatf(
                   "reset in mid-encode after %0d coded beats", cod.beats_total));
    reset_and_touch(drops);
    wait_cycles(50);
    host.read_counter(ALF_REG_DROP_COUNT_LO, drop_count);
    alf_log::check(drop_count == drops, $sformatf(
                   "DROP_COUNT %0d after one bit-stream packet without a job", drop_count));
    host.wr(ALF_REG_DROP_COUNT_LO, 0);
    src.packets_drained  = 0;
    bits.packets_drained = 0;

    // Encode again from a clean state
    reprogram();
    set_timeout_all(3000);
    for (int i = 0; i < 4; i++) host.submit(enc_job(i, 1024, 0, i));
    host.submit(job(0, 512, 0, 0, 3));
    finish_enc();
    check_counters = 1'b1;
  endtask

  task test_enc_collision();
    bring_up();
    host.submit(enc_job(0, 1024, 3));
    host.submit(enc_job(0, 1024, 2, 1));
    host.submit(enc_job(1, 128, 3, 2));
    host.submit(job(1, 512, 0, 0, 3));
    host.submit(enc_job(1, 128, 2));
    finish_enc();
  endtask

  // Steady-state encode rate at K = 8,192 with a full-rate bit stream and no coded backpressure,
  // of the binary or the duo-binary code
  task test_enc_throughput(bit duo = 1'b0);
    int rates[2] = '{0, 2};
    string names[2] = '{"1/3", "8/9"};
    string code_name = duo ? "duo-binary " : "";
    int blocks = 10;
    int pset = 0;
    bring_up(5, 5);
    if (duo) begin
      program_duo_psets();
      pset = DUO_SET;
    end
    bits.valid_pct = 100;
    bits.req_ready_pct = 100;
    bits.back_to_back = 1'b1;
    cod.ready_pct = 100;
    cod.hold_chance = 0;
    foreach (rates[r]) begin
      alf_job sent[$];
      int finished;
      longint gap;
      longint widest;
      real cycles_per_block;
      real gbps;

      // Submit the whole batch on one ring
      for (int i = 0; i < blocks; i++) begin
        alf_job j = enc_job(0, 8192, pset, rates[r]);
        host.submit(j);
        sent.push_back(j);
      end
      wait_done();
      finished = 0;
      foreach (sent[i])
      if (sent[i].seen_status == ALF_ST_OK && cod.last_beat_cycle.exists(sent[i].tag)) finished++;
      if (finished < blocks) begin
        alf_log::fail($sformatf("%sencode throughput at R = %s not measured, %0d of %0d blocks sent",
                                code_name, names[r], finished, blocks));
        continue;
      end

      // Time the blocks after the first two by their TLAST beats
      widest = 0;
      for (int i = 2; i < blocks; i++) begin
        gap = cod.last_beat_cycle[sent[i].tag] - cod.last_beat_cycle[sent[i-1].tag];
        if (gap > widest) widest = gap;
      end
      cycles_per_block = real'(cod.last_beat_cycle[sent[blocks-1].tag] -
                               cod.last_beat_cycle[sent[1].tag]) / real'(blocks - 2);
      gbps = 8192.0 / cycles_per_block * 0.533;
      alf_log::note($sformatf(
                    "%sencode throughput at R = %s: %.1f cycles per block (largest %0d) over %0d blocks, %.2f Gb/s at 533 MHz (target 12)",
                    code_name, names[r], cycles_per_block, widest, blocks - 2, gbps));
      alf_log::check(gbps >= 12.0, $sformatf(
                     "%sencode throughput at R = %s %.2f Gb/s against 12 Gb/s", code_name, names[r],
                     gbps));
    end
    finish_enc();
  endtask

  // Names of the encoder and HARQ tests
  task run_codec_test(output bit found);
    found = 1'b1;
    case (test_name)
      "enc_mixed": test_enc_mixed();
      "enc_full_beats": test_enc_full_beats();
      "enc_closed_loop": test_enc_closed_loop();
      "enc_stall": test_enc_stall();
      "enc_tuser_change": test_enc_tuser_change();
      "enc_mislabel": test_enc_mislabel();
      "enc_unknown": test_enc_unknown();
      "enc_short": test_enc_short();
      "enc_long": test_enc_long();
      "enc_backpressure": test_enc_backpressure();
      "enc_reset": test_enc_reset();
      "enc_collision": test_enc_collision();
      "enc_throughput": test_enc_throughput();
      "harq_chase": test_harq_chase();
      "harq_ir": test_harq_ir();
      "harq_saturation": test_harq_saturation();
      "harq_mismatch": test_harq_mismatch();
      "harq_dr4": test_harq_dr4();
      "harq_dr5": test_harq_dr5();
      "harq_back_to_back": test_harq_back_to_back();
      "harq_order": test_harq_order();
      "harq_bus_error": test_harq_bus_error();
      "harq_backpressure": test_harq_backpressure();
      "harq_reset": test_harq_reset();
      default: found = 1'b0;
    endcase
  endtask
