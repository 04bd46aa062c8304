// HARQ tests, included in alf_env

  // One transmission: src 0 means no combining, dst 0 no store
  function alf_job harq_tx(int q, int k, int rate, longint unsigned src_addr,
                           longint unsigned dst_addr, int info, int snr_cdb, int pset = 0);
    alf_job j = job(q, k, pset, rate, 6, 0, snr_cdb);
    j.llr_scale = 4;
    j.harq_combine = src_addr != 0;
    j.harq_src = src_addr;
    j.harq_store = dst_addr != 0;
    j.harq_dst = dst_addr;
    if (info >= 0) hx.info_seed[j.tag] = info;
    return j;
  endfunction

  // Transmissions on alternating buffers, each checked before the next
  task harq_sequence(string name, int q, int k, int rates[$], int snr_cdb, int info);
    longint unsigned buffers[2];
    alf_job j;
    buffers[0] = hx.alloc_harq();
    buffers[1] = hx.alloc_harq();
    foreach (rates[t]) begin
      longint unsigned src_addr = t == 0 ? 0 : buffers[(t+1)%2];
      longint unsigned dst_addr = buffers[t%2];
      j = harq_tx(q, k, rates[t], src_addr, dst_addr, info, snr_cdb);
      host.submit(j);
      wait_done();
      alf_log::note($sformatf(
                    "%s transmission %0d at rate entry %0d: status %0d, model %0d",
                    name,
                    t + 1,
                    rates[t],
                    j.seen_status,
                    j.model_status
                    ));
      hx.check_harq(dst_addr, $sformatf("%s transmission %0d destination", name, t + 1));
      alf_log::check(sbx.header_cycle.exists(j.tag) && j.req_cycle >= 0 &&
                     sbx.header_cycle[j.tag] < j.req_cycle, $sformatf(
                     "%s transmission %0d wrote its invalid header before its input request",
                     name,
                     t + 1
                     ));
      if (src_addr != 0)
        hx.check_harq(src_addr, $sformatf("%s transmission %0d source", name, t + 1));
      alf_log::check(alf_dpi_harq_buf_byte(hx.images[dst_addr], 8) == t + 1 || t + 1 > 255,
                     $sformatf("%s transmission %0d COUNT in the model", name, t + 1));
    end
  endtask

  task test_harq_chase();
    bring_up();
    harq_sequence("chase", 0, 1024, '{2, 2, 2, 2}, 300, 11);
    harq_sequence("chase", 1, 512, '{1, 1}, 100, 12);
  endtask

  task test_harq_ir();
    bring_up();
    harq_sequence("IR", 0, 1024, '{2, 1, 0}, 0, 21);
    harq_sequence("IR", 2, 2048, '{2, 1, 0}, -100, 22);
  endtask

  // Four same-sign saturated transmissions of one block
  task test_harq_saturation();
    longint unsigned buffers[2];
    int seed;
    bring_up();
    buffers[0] = hx.alloc_harq();
    buffers[1] = hx.alloc_harq();
    seed = int'($urandom);
    for (int t = 0; t < 4; t++) begin
      alf_job j = job(t % 4, 512, 0, 0, 4, 3);
      int ok;
      j.seed = seed;
      j.llr_scale = 16;
      j.harq_combine = t > 0;
      j.harq_src = t > 0 ? buffers[(t+1)%2] : 0;
      j.harq_store = 1'b1;
      j.harq_dst = buffers[t%2];
      host.submit(j);
      wait_done();
      hx.check_harq(buffers[t%2], $sformatf("saturation transmission %0d", t + 1));
      ok = 1;
      for (int i = 0; i < 3 * 512; i++) begin
        int sum = hx.harq_sum(buffers[t%2], i);
        if (sum != 31 * (t + 1) && sum != -31 * (t + 1)) ok = 0;
      end
      alf_log::check(ok != 0, $sformatf("every sum is +-%0d after transmission %0d", 31 * (t + 1),
                                        t + 1));
    end
  endtask

  // Each mismatch fails alone, with no input request and no write
  task test_harq_mismatch();
    longint unsigned sources[4];
    longint unsigned dests[4];
    alf_job bad[$];
    bring_up();
    foreach (sources[i]) begin
      sources[i] = hx.alloc_harq();
      dests[i]   = hx.alloc_harq();
      hx.harq_prefill(dests[i], 1, 512, 0, 9, 5);
    end
    hx.harq_prefill(sources[0], 1, 1024, 0, 2, 0, 31);
    hx.harq_prefill(sources[1], 1, 512, 1, 2, 0, 32);
    hx.harq_prefill(sources[2], 0, 512, 0, 2, 0, 33);
    hx.harq_prefill(sources[3], 1, 512, 0, 2, 0, 34);
    for (int i = 0; i < 3; i++) begin
      alf_job j = harq_tx(i, 512, 0, sources[i], dests[i], -1, 300);
      bad.push_back(j);
      host.submit(j);
      host.submit(job(i, 512, 0, 1, 3, 0, 400));
    end
    host.submit(harq_tx(3, 512, 0, sources[3], dests[3], -1, 300));
    host.submit(job(0, 256, 0, 0, 3, 0, 400));
    wait_done();
    foreach (bad[i])
      alf_log::check(bad[i].seen_status == ALF_ST_HARQ_MISMATCH && bad[i].req_cycle < 0,
                     $sformatf("mismatch %0d: status %0d, input requested %0d", i,
                               bad[i].seen_status, bad[i].req_cycle >= 0));
    foreach (sources[i]) hx.check_harq(sources[i], $sformatf("source %0d", i));
    foreach (dests[i]) hx.check_harq(dests[i], $sformatf("destination %0d", i));
  endtask

  // A bad retransmission leaves the stored source intact (DR-4). Each retransmission stores to
  // a fresh buffer, because writes of a job that failed in its input may land after its
  // completion.
  task test_harq_dr4();
    longint unsigned a;
    longint unsigned b;
    longint unsigned c;
    longint unsigned d;
    alf_job j;
    bring_up();
    set_timeout_all(1000);
    a = hx.alloc_harq();
    b = hx.alloc_harq();
    c = hx.alloc_harq();
    d = hx.alloc_harq();
    host.submit(harq_tx(0, 1024, 2, 0, a, 41, 200));
    wait_done();
    hx.check_harq(a, "first transmission");

    j = harq_tx(0, 1024, 1, a, b, 41, 200);
    j.fault = FAULT_SHORT;
    j.fault_amount = 100;
    host.submit(j);
    wait_done();
    hx.check_harq(a, "source after a truncated retransmission");
    hx.check_harq(b, "destination after a truncated retransmission");

    j = harq_tx(1, 1024, 1, a, c, 41, 200);
    j.fault = FAULT_MISLABEL;
    host.submit(j);
    wait_done();
    hx.check_harq(a, "source after a mislabeled retransmission");
    hx.check_harq(c, "destination after a mislabeled retransmission");

    host.submit(harq_tx(0, 1024, 0, a, d, 41, 200));
    wait_done();
    hx.check_harq(a, "source after the good retransmission");
    hx.check_harq(d, "destination of the good retransmission");
    hx.check_harq(b, "destination of the truncated retransmission at the end");
    expect_all_drops();
  endtask

  // A failure after the combine has started leaves the destination invalid (DR-5)
  task test_harq_dr5();
    longint unsigned a;
    longint unsigned b;
    longint unsigned c;
    longint unsigned d;
    longint unsigned e;
    longint unsigned f;
    alf_job j;
    bring_up();
    a = hx.alloc_harq();
    b = hx.alloc_harq();
    c = hx.alloc_harq();
    d = hx.alloc_harq();
    e = hx.alloc_harq();
    f = hx.alloc_harq();

    // Parameter set 3 collides, and the header matches it
    hx.harq_prefill(a, 1, 1024, 3, 1, 0, 51);
    hx.harq_prefill(b, 1, 1024, 3, 4, 7);
    j = harq_tx(0, 1024, 0, a, b, -1, 300, 3);
    host.submit(j);
    wait_done();
    alf_log::check(j.seen_status == ALF_ST_ILV_COLLISION, $sformatf(
                   "collision after combining: status %0d", j.seen_status));
    hx.check_harq(a, "source after a collision");
    hx.check_harq(b, "destination after a collision");

    // Read error on a data beat of the source
    hx.harq_prefill(c, 1, 1024, 0, 1, 0, 52);
    hx.harq_prefill(d, 1, 1024, 0, 4, 7);
    mem.add_read_error(c + 64 * 20, c + 64 * 21);
    j = harq_tx(1, 1024, 1, c, d, -1, 300);
    hx.harq_bus_error[j.tag] = 1'b1;
    host.submit(j);
    wait_done();
    hx.check_harq(c, "source after a read error");
    hx.check_harq(d, "destination after a read error");

    // Write error on a data beat of the destination
    mem.add_write_error(e + 64 * 9, e + 64 * 10);
    hx.harq_prefill(a, 1, 1024, 0, 1, 0, 53);
    j = harq_tx(2, 1024, 1, a, e, -1, 300);
    j.sum_write_error = 1'b1;
    hx.harq_bus_error[j.tag] = 1'b1;
    host.submit(j);
    wait_done();
    hx.check_harq(e, "destination after a write error");
    hx.check_harq(a, "source after a write error");

    // A good job still combines afterwards
    host.submit(harq_tx(3, 1024, 0, a, f, -1, 300));
    wait_done();
    hx.check_harq(f, "destination of a good job after the failures");
    hx.check_harq(b, "destination of the collision at the end");
  endtask

  // Combining jobs back to back on every queue (DR-10)
  task test_harq_back_to_back();
    longint unsigned sources[8];
    longint unsigned dests[8];
    bring_up();
    foreach (sources[i]) begin
      sources[i] = hx.alloc_harq();
      dests[i]   = hx.alloc_harq();
      hx.harq_prefill(sources[i], 1, 1024, 0, i + 1, 0, 60 + i);
    end
    foreach (sources[i]) host.submit(harq_tx(i % 4, 1024, i % 3, sources[i], dests[i], -1, 200));
    wait_done();
    foreach (dests[i]) hx.check_harq(dests[i], $sformatf("back-to-back destination %0d", i));
    foreach (sources[i]) hx.check_harq(sources[i], $sformatf("back-to-back source %0d", i));
  endtask

  // Jobs that name each other's destination run in order
  task test_harq_order();
    longint unsigned a;
    longint unsigned b;
    longint unsigned c;
    longint unsigned d;
    alf_job first;
    bring_up();
    a = hx.alloc_harq();
    b = hx.alloc_harq();
    c = hx.alloc_harq();
    d = hx.alloc_harq();
    hx.harq_prefill(a, 1, 512, 0, 3, 0, 71);
    hx.harq_prefill(c, 1, 512, 0, 5, 0, 72);

    // One queue, ring order
    host.submit(harq_tx(0, 512, 1, a, b, 70, 100));
    host.submit(harq_tx(0, 512, 0, b, a, 70, 100));
    wait_done();
    hx.check_harq(a, "same queue, second destination");
    hx.check_harq(b, "same queue, first destination");

    // The later job sits on a higher-priority queue
    first = harq_tx(2, 512, 2, c, d, 73, 200);
    host.submit(first);
    while (first.req_cycle < 0 && first.done_cycle < 0) @(posedge ctl.clk);
    host.submit(harq_tx(1, 512, 0, d, c, 73, 200));
    wait_done();
    hx.check_harq(c, "two queues, second destination");
    hx.check_harq(d, "two queues, first destination");
  endtask

  task test_harq_bus_error();
    longint unsigned sources[4];
    longint unsigned dests[4];
    longint unsigned store_only;
    alf_job j;
    bring_up();
    foreach (sources[i]) begin
      sources[i] = hx.alloc_harq();
      dests[i]   = hx.alloc_harq();
      hx.harq_prefill(sources[i], 1, 512, 0, 1, 0, 80 + i);
    end

    // Header read error: no input request
    mem.add_read_error(sources[0], sources[0] + 64);
    j = harq_tx(0, 512, 0, sources[0], dests[0], -1, 300);
    hx.hdr_read_error[j.tag] = 1'b1;
    host.submit(j);

    // Data read error, data write error, commit write error
    mem.add_read_error(sources[1] + 64 * 7, sources[1] + 64 * 8);
    j = harq_tx(1, 512, 1, sources[1], dests[1], -1, 300);
    hx.harq_bus_error[j.tag] = 1'b1;
    host.submit(j);
    mem.add_write_error(dests[2] + 64 * 3, dests[2] + 64 * 4);
    j = harq_tx(2, 512, 1, sources[2], dests[2], -1, 300);
    j.sum_write_error = 1'b1;
    hx.harq_bus_error[j.tag] = 1'b1;
    host.submit(j);
    mem.add_write_error(dests[3], dests[3] + 64);
    j = harq_tx(3, 512, 0, sources[3], dests[3], -1, 300);
    hx.harq_bus_error[j.tag] = 1'b1;
    host.submit(j);
    host.submit(job(0, 512, 0, 0, 3, 0, 400));
    store_only = hx.alloc_harq();
    host.submit(harq_tx(1, 512, 0, 0, store_only, -1, 400));
    wait_done();
    hx.check_harq(store_only, "store-only destination after the bus errors");
    foreach (dests[i]) hx.check_harq(dests[i], $sformatf("destination after bus error %0d", i));
    foreach (sources[i]) hx.check_harq(sources[i], $sformatf("source after bus error %0d", i));
  endtask

  task test_harq_backpressure();
    longint unsigned sources[4];
    longint unsigned dests[4];
    bring_up();
    mem.set_backpressure(30);
    mem.b_delay_max = 80;
    mem.read_latency = 120;
    src.valid_pct = 60;
    harq_sequence("backpressure", 0, 1024, '{2, 1, 0}, 100, 91);
    foreach (sources[i]) begin
      sources[i] = hx.alloc_harq();
      dests[i]   = hx.alloc_harq();
      hx.harq_prefill(sources[i], 1, 2048, 0, 1, 0, 92 + i);
    end
    foreach (sources[i]) host.submit(harq_tx(i, 2048, 2 - i % 3, sources[i], dests[i], -1, 300));
    wait_done();
    foreach (dests[i]) hx.check_harq(dests[i], $sformatf("backpressure destination %0d", i));
  endtask

  task test_harq_reset();
    longint unsigned a;
    longint unsigned b;
    int drops;
    int waited;
    int unsigned value;
    bring_up();
    set_timeout_all(3000);
    a = hx.alloc_harq();
    b = hx.alloc_harq();
    hx.harq_prefill(a, 1, 4096, 0, 2, 0, 101);
    hx.harq_prefill(b, 1, 4096, 0, 6, 3);
    host.submit(harq_tx(0, 4096, 0, a, b, -1, 300));
    waited = 0;
    while (sbx.harq_writes < 6 && waited < 60000) begin
      @(posedge ctl.clk);
      waited++;
    end
    alf_log::check(sbx.harq_writes >= 6, $sformatf(
                   "reset in mid-combine after %0d HARQ writes", sbx.harq_writes));
    reset_and_touch(drops);
    hx.expect_invalid(b, 4096);
    wait_cycles(50);
    host.read_counter(ALF_REG_DROP_COUNT_LO, drop_count);
    alf_log::check(drop_count == drops, $sformatf(
                   "DROP_COUNT %0d after one bit-stream packet without a job", drop_count));
    host.wr(ALF_REG_DROP_COUNT_LO, 0);
    src.packets_drained  = 0;
    bits.packets_drained = 0;
    hx.check_harq(a, "source after reset");
    hx.check_harq(b, "destination after reset");

    // The same combine runs to the end after the reset
    reprogram();
    set_timeout_all(3000);
    host.submit(harq_tx(1, 4096, 0, a, b, -1, 300));
    wait_done();
    hx.check_harq(b, "destination of the combine after reset");
    check_counters = 1'b1;
  endtask
