// Tests for the cover points of the test plan

  // K classes, rate entries and iteration counts without early termination
  task test_cov_sweep();
    int sizes[4] = '{128, 256, 1152, 4224};
    int rates[5] = '{0, 1, 2, 3, 5};
    int iterations[3] = '{1, 2, 5};
    int n;
    bring_up();
    n = 0;
    foreach (sizes[s]) begin
      foreach (rates[r])
      foreach (iterations[i]) begin
        host.submit(job(n % 4, sizes[s], 0, rates[r], iterations[i], 0, 300 + 40 * (n % 8)));
        n++;
      end
      wait_done();
    end
  endtask

  // Rebuild from its seed the sweep block that the 16-bit CRC of parameter set 0 passes with
  // 287 wrong bytes, so the miss stays in the suite when the sweep's random draws move
  task test_cov_crc_miss();
    alf_job j;
    bring_up();
    j = job(1, 4224, 0, 2, 5, 0, 500);
    j.seed = 625639372;
    host.submit(j);
    wait_done();
  endtask

  // Early termination across the SNR range, so blocks stop at different iterations
  task test_cov_early_stop();
    alf_job j;
    bring_up();
    for (int round = 0; round < 3; round++) begin
      for (int snr = -40; snr <= 160; snr += 20) begin
        j = job(snr / 20 & 3, 1024, 0, round % 2, 16, 0, snr + 5 * round);
        j.et = 1'b1;
        host.submit(j);
      end
      wait_done();
    end

    // Fine steps around the threshold of rate 1/3, where blocks converge late
    for (int snr = -30; snr <= 30; snr += 3) begin
      j = job((snr + 30) / 3 & 3, 1024, 0, 0, 16, 0, snr);
      j.et = 1'b1;
      host.submit(j);
    end
    wait_done();

    // Converge late from a fixed noise seed, so that a stop between iterations 7 and 15 does not
    // rest on the random draws, which follow the design's timing
    j = job(0, 1024, 0, 0, 16, 0, -30);
    j.et = 1'b1;
    j.seed = 294;
    host.submit(j);
    wait_done();

    // A block that runs to a bound of one iteration
    j = job(0, 512, 0, 0, 1, 0, 300);
    j.et = 1'b1;
    host.submit(j);
    wait_done();
  endtask

  // Reset at several points of a mixed load, then a clean run
  task test_cov_reset_busy();
    int delays[5] = '{20, 150, 600, 1500, 3000};
    int drops;
    int unsigned value;
    int wresp;
    int rresp;
    bit access_done;
    bring_up();
    foreach (delays[d]) begin
      set_timeout_all(3000);
      host.submit(enc_job(0, 8192, 0, 0));
      host.submit(job(1, 2048, 0, 1, 4, 0, 300));
      host.submit(job(2, 4224, 0, 0, 3, 0, 400));
      host.submit(enc_job(3, 4096, 0, 2));
      host.submit(job(3, 1024, 0, 2, 2, 0, 500));
      wait_cycles(delays[d]);

      // A register access in flight as reset is asserted
      access_done = 1'b0;
      fork
        begin
          axil.access(1'b1, ALF_REG_EPOCH, host.epoch, 4'hF, wresp, 1'b1, ALF_REG_ID, value, rresp);
          access_done = 1'b1;
        end
      join_none
      while (!(axil.vif.awvalid || axil.vif.arvalid || axil.vif.bvalid || axil.vif.rvalid))
        @(posedge ctl.clk);
      alf_log::note($sformatf("reset %0d cycles into the load, %0d jobs pending", delays[d],
                              sb.pending()));
      reset_and_touch(drops);
      wait (access_done);
      wait_cycles(50);
      host.read_counter(ALF_REG_DROP_COUNT_LO, drop_count);
      host.wr(ALF_REG_DROP_COUNT_LO, 0);
      src.packets_drained  = 0;
      bits.packets_drained = 0;
      reprogram();
    end

    // Reset while output writes are open, with write responses held back
    set_timeout_all(3000);
    mem.b_delay_min = 300;
    mem.b_delay_max = 400;
    host.submit(job(0, 2048, 0, 0, 2, 0, 400));
    while (alf_tb_cov::get().writes_open[2] == 0) @(posedge ctl.clk);
    alf_log::note("reset with output writes open");
    reset_and_touch(drops);
    mem.b_delay_min = 0;
    mem.b_delay_max = 8;
    wait_cycles(50);
    host.wr(ALF_REG_DROP_COUNT_LO, 0);
    src.packets_drained  = 0;
    bits.packets_drained = 0;
    reprogram();

    // Normal traffic after the last reset
    set_timeout_all(3000);
    host.submit(enc_job(0, 1024, 0, 1));
    for (int i = 0; i < 4; i++) host.submit(job(i, 512, 0, i, 4, 0, 300));
    finish_enc();
    check_counters = 1'b1;
  endtask

  // One HARQ job of the given flags that ends with the given status
  function alf_job harq_case(int q, bit combine, bit store, int status);
    longint unsigned source;
    longint unsigned dest;
    int k = 512;
    int pset = 0;
    int snr = 400;
    alf_job j;
    source = combine ? hx.alloc_harq() : 0;
    dest = store ? hx.alloc_harq() : 0;
    if (status == ALF_ST_NO_CRC) pset = 1;
    if (status == ALF_ST_ILV_COLLISION) pset = 3;
    if (status == ALF_ST_CRC_FAIL) snr = -300;
    if (store) hx.harq_prefill(dest, 1, k, 0, 3, 5);
    if (combine) hx.harq_prefill(source, 1, status == ALF_ST_HARQ_MISMATCH ? 1024 : k, pset, 1, 0);
    j = harq_tx(q, k, 0, source, dest, -1, snr, pset);
    case (status)
      ALF_ST_DESC_INVALID: begin
        if (combine && store) j.harq_dst = j.harq_src;
        else if (combine) j.harq_src += 8;
        else j.harq_dst += 8;
      end
      ALF_ST_PSET_INVALID: j.pset = 5;
      ALF_ST_K_INVALID: j.k = 896;
      ALF_ST_INPUT_LABEL: j.fault = FAULT_SKIP;
      ALF_ST_INPUT_SHORT: begin
        j.fault = FAULT_SHORT;
        j.fault_amount = 100;
      end
      ALF_ST_INPUT_LONG: begin
        j.fault = FAULT_LONG;
        j.fault_amount = 1;
      end
      ALF_ST_INPUT_TIMEOUT: j.fault = FAULT_UNANSWERED;
      ALF_ST_BUS_ERROR: begin
        hx.harq_bus_error[j.tag] = 1'b1;
        if (combine) mem.add_read_error(source + 64 * 5, source + 64 * 6);
        else mem.add_write_error(dest + 64 * 5, dest + 64 * 6);
      end
      default: ;
    endcase
    return j;
  endfunction

  // Every status of combining, storing and combining-and-storing jobs, one job at a time
  task test_cov_harq_kinds();
    int statuses[12] = '{
        ALF_ST_OK,
        ALF_ST_CRC_FAIL,
        ALF_ST_NO_CRC,
        ALF_ST_DESC_INVALID,
        ALF_ST_PSET_INVALID,
        ALF_ST_K_INVALID,
        ALF_ST_INPUT_LABEL,
        ALF_ST_INPUT_SHORT,
        ALF_ST_INPUT_LONG,
        ALF_ST_INPUT_TIMEOUT,
        ALF_ST_ILV_COLLISION,
        ALF_ST_BUS_ERROR
    };
    alf_job j;
    pset_t spare;
    bring_up();
    set_timeout_all(1000);

    // Invalidate and restore a set that no queued job names
    host.submit(job(0, 2048, 0, 0, 3, 0, 400));
    spare = host.psets[12];
    host.invalidate_pset(12);
    host.program_pset(12, spare);
    wait_done();

    // An encode descriptor with a HARQ flag
    j = enc_job(1, 512, 0, 0);
    j.harq_store = 1'b1;
    j.harq_dst = hx.alloc_harq();
    host.submit(j);
    finish_enc();
    alf_log::check(j.seen_status == ALF_ST_DESC_INVALID, $sformatf(
                   "encode descriptor with HARQ_STORE: status %0d", j.seen_status));

    for (int kind = 0; kind < 3; kind++) begin
      bit combine = kind != 1;
      bit store = kind != 0;
      foreach (statuses[s]) begin
        j = harq_case(s % 4, combine, store, statuses[s]);
        host.submit(j);

        // A skipped packet fails its job only when the next packet arrives
        if (statuses[s] == ALF_ST_INPUT_LABEL) host.submit(job(s % 4, 512, 0, 0, 3, 0, 400));
        wait_done();
        alf_log::check(j.seen_status == statuses[s], $sformatf(
                       "HARQ combine %0d store %0d: status %0d, aimed at %0d", combine, store,
                       j.seen_status, statuses[s]));
      end
      if (combine) begin
        j = harq_case(kind, combine, store, ALF_ST_HARQ_MISMATCH);
        host.submit(j);
        wait_done();
        alf_log::check(j.seen_status == ALF_ST_HARQ_MISMATCH, $sformatf(
                       "HARQ combine %0d store %0d: status %0d on a mismatched header", combine,
                       store, j.seen_status));
      end
    end

    // Completion record write error on an encode job
    sb.cq_error_slot[3][host.cq_cons[3]] = 1'b1;
    mem.add_write_error(host.cq_base[3] + 64 * longint'(host.cq_cons[3]),
                        host.cq_base[3] + 64 * longint'(host.cq_cons[3]) + 64);
    host.submit(enc_job(3, 512, 0, 0));
    finish_enc();
  endtask

  // Ring sizes outside 2 to 12, the unmapped words of a parameter set, and odd K
  task test_cov_regs_checks();
    int sizes[4] = '{0, 1, 13, 15};
    int odd_k[3] = '{129, 1001, 8191};
    int unsigned value;
    int resp;
    bring_up();
    for (int q = 0; q < ALF_NUM_QUEUES; q++) begin
      foreach (sizes[i]) begin
        int clamped = sizes[i] < 2 ? 2 : 12;
        host.enable_queue(q, 1'b0);
        host.wr(alf_q_reg(q, ALF_Q_DQ_SIZE), sizes[i]);
        host.rd(alf_q_reg(q, ALF_Q_DQ_SIZE), value);
        alf_log::check(value == clamped, $sformatf("q%0d DQ_SIZE written %0d reads %0d", q,
                                                   sizes[i], value));
        host.wr(alf_q_reg(q, ALF_Q_CQ_SIZE), sizes[i]);
        host.rd(alf_q_reg(q, ALF_Q_CQ_SIZE), value);
        alf_log::check(value == clamped, $sformatf("q%0d CQ_SIZE written %0d reads %0d", q,
                                                   sizes[i], value));
      end
    end

    // Words of a set window that the map leaves out
    for (int offset = 'h1C; offset < 'h40; offset += 4) begin
      axil.write(alf_ps_reg(14, offset), 'hFFFF_FFFF, resp);
      alf_log::check(resp == 2, $sformatf("write of set word 0x%02h gave resp %0d", offset, resp));
      axil.read(alf_ps_reg(14, offset), value, resp);
      alf_log::check(resp == 2 && value == 0, $sformatf(
                     "read of set word 0x%02h gave resp %0d data 0x%08h", offset, resp, value));
    end
    for (int l = 0; l < 4; l++) begin
      host.rd(alf_ps_reg(14, alf_ps_s(l)), value);
      alf_log::check(value == 0, $sformatf("S(%0d) of set 14 reads 0x%08h", l, value));
    end

    // Decode again on the usual rings, with K that is not even
    for (int q = 0; q < ALF_NUM_QUEUES; q++) host.setup_queue(q, 4, 4);
    for (int q = 0; q < ALF_NUM_QUEUES; q++) host.enable_queue(q, 1'b1);
    foreach (odd_k[i]) host.submit(job(i, odd_k[i], 0, 0, 3));
    host.submit(job(3, 1024, 0, 1, 3, 0, 400));
    wait_done();
  endtask

  task run_cov_test(output bit found);
    found = 1'b1;
    case (test_name)
      "cov_sweep": test_cov_sweep();
      "cov_crc_miss": test_cov_crc_miss();
      "cov_early_stop": test_cov_early_stop();
      "cov_reset_busy": test_cov_reset_busy();
      "cov_harq_kinds": test_cov_harq_kinds();
      "cov_regs_checks": test_cov_regs_checks();
      default: found = 1'b0;
    endcase
  endtask
