// Repetition tests, included in alf_env

// Rate entries of the repeated sets, see make_pset
localparam int RATE_REP2 = 4;
localparam int RATE_REP3 = 5;
localparam int RATE_REP4 = 6;
localparam int RATE_REP3_HIGH = 7;

// Reset and program the block with the repeated rate entries
task bring_up_rep(int dq_log2 = 5, int cq_log2 = 5);
  rep_rates = 1'b1;
  bring_up(dq_log2, cq_log2);
endtask

// The model's repeated coded stream against its own stream at REP = 1, bit by bit and packed
function void check_repeated_model(alf_job j);
  chandle repeated = hx.enc_models[j.tag];
  chandle plain;
  int rep = j.rep_count();
  int bad = 0;
  int bits;
  plain = hx.new_encoder(j);
  alf_dpi_enc_set_rep(plain, 1);
  for (int i = 0; i < j.k; i++) alf_dpi_enc_set_bit(plain, i, alf_dpi_enc_bit(repeated, i));
  void'(alf_dpi_enc_run(plain));
  bits = alf_dpi_enc_nbits(repeated);
  if (bits != rep * alf_dpi_enc_nbits(plain)) bad++;
  for (int b = 0; b < bits && bad == 0; b++)
    if (alf_dpi_enc_coded_bit(repeated, b) != alf_dpi_enc_coded_bit(plain, b / rep)) bad++;
  for (int beat = 0; beat < alf_dpi_enc_beats(repeated) && bad == 0; beat++) begin
    int count = alf_dpi_enc_beat_count(repeated, beat);
    int expected = (beat == alf_dpi_enc_beats(repeated) - 1) ? bits - 128 * beat : 128;
    if (count != (expected == 128 ? 0 : expected)) bad++;
    for (int w = 0; w < 4; w++) begin
      int unsigned word = alf_dpi_enc_beat_word(repeated, beat, w);
      for (int t = 0; t < 32; t++) begin
        int index = 128 * beat + 32 * w + t;
        int value = index < bits ? alf_dpi_enc_coded_bit(repeated, index) : 0;
        if (word[t] != value[0]) bad++;
      end
    end
  end
  alf_dpi_enc_free(plain);
  alf_log::check(bad == 0, $sformatf(
                 "model coded stream of tag 0x%08h at REP %0d repeats its REP = 1 stream (K %0d, %0d bits)",
                 j.tag, rep, j.k, bits));
endfunction

// Encode, send the model's coded block through AWGN, decode, at R = 1/6 and 1/12
task test_rep_closed_loop();
  int rates[2] = '{RATE_REP2, RATE_REP4};
  int snr[2] = '{0, -300};
  int sizes[2] = '{1024, 2048};
  bring_up_rep();
  foreach (rates[r])
    foreach (sizes[n]) begin
      alf_job e;
      alf_job d;
      int errors;
      e = enc_job(r, sizes[n], 0, rates[r]);
      hx.info_seed[e.tag] = 5000 + 10 * r + n;
      host.submit(e);
      wait_done();
      check_repeated_model(e);
      d = job(r, sizes[n], 0, rates[r], 6, 0, snr[r]);
      d.llr_scale = 4;
      d.et = 1'b1;
      hx.info_seed[d.tag] = 5000 + 10 * r + n;
      host.submit(d);
      wait_done();
      errors = 0;
      for (int i = 0; i < sizes[n]; i++)
        if (d.hd_bytes[i/8][i%8] != alf_dpi_enc_bit(hx.enc_models[e.tag], i)) errors++;
      alf_log::check(e.seen_status == ALF_ST_OK && d.seen_status == ALF_ST_OK && errors == 0,
                     $sformatf(
                     "REP %0d closed loop at K = %0d, Es/N0 %0d cdB: encode status %0d, decode status %0d, %0d bits differ",
                     d.rep_count(),
                     sizes[n],
                     snr[r],
                     e.seen_status,
                     d.seen_status,
                     errors
                     ));
    end
  cod.final_check();
endtask

// A REP = 1 and a REP = 4 transmission of one block through one HARQ buffer at the same
// LLR_SCALE, then a REP = 2 one on the other buffer (LW-3)
task test_rep_harq_scale();
  longint unsigned buffers[2];
  int rates[3] = '{0, RATE_REP4, RATE_REP2};
  int snr[3] = '{-300, -600, -300};
  alf_job j;
  bring_up_rep();
  buffers[0] = hx.alloc_harq();
  buffers[1] = hx.alloc_harq();
  foreach (rates[t]) begin
    longint unsigned src_addr = t == 0 ? 0 : buffers[(t+1)%2];
    longint unsigned dst_addr = buffers[t%2];
    j = harq_tx(t % 4, 1024, rates[t], src_addr, dst_addr, 61, snr[t]);
    j.llr_scale = 6;
    host.submit(j);
    wait_done();
    alf_log::note($sformatf(
                  "transmission %0d at REP %0d, LLR_SCALE %0d: status %0d, model %0d, %0d clipped",
                  t + 1,
                  j.rep_count(),
                  j.llr_scale,
                  j.seen_status,
                  j.model_status,
                  j.clip_count
                  ));
    hx.check_harq(dst_addr, $sformatf("REP %0d transmission %0d destination", j.rep_count(), t + 1));
    if (src_addr != 0)
      hx.check_harq(src_addr, $sformatf("REP %0d transmission %0d source", j.rep_count(), t + 1));
  end
endtask

// A late packet of the expected length on a source slower than the stream: one request is
// held past its timeout, and every job behind it must still take its own packet (LW-1)
task late_packet_case(string name, fault_e fault, int rate, int k, int late_k, int late_iter,
                      int timeout, int hold, int jobs_total, bit encode);
  alf_job sent[$];
  alf_job late_job;
  int good;
  int bad;
  longint unsigned drops_before;
  longint unsigned drops_after;
  alf_log::note($sformatf("%s: K %0d, INPUT_TIMEOUT %0d, %0d jobs", name, k, timeout, jobs_total));
  host.read_counter(ALF_REG_DROP_COUNT_LO, drops_before);
  set_timeout_all(timeout);
  for (int i = 0; i < jobs_total; i++) begin
    alf_job j;
    if (encode) j = enc_job(i % 2, k, 0, rate);
    else begin
      // The job ahead of the late one is short, so that the engine soon has room for the job
      // after it
      j = job(i % 2, i == 1 ? 1024 : (i == 2 ? late_k : k), 0, rate,
              i == 1 ? 2 : (i == 2 ? late_iter : 4), 0, 0);
      j.et = 1'b1;
      j.llr_scale = 4;
    end
    if (i == 2) begin
      j.fault = fault;
      j.fault_amount = hold;
      late_job = j;
    end
    host.submit(j);
    sent.push_back(j);
  end
  wait_done();
  if (encode) cod.final_check();
  good = 0;
  bad = 0;
  foreach (sent[i])
    if (sent[i] != late_job) begin
      if ((encode && sent[i].seen_status == ALF_ST_OK) ||
          (!encode && decoded_status(sent[i].seen_status)))
        good++;
      else bad++;
    end
  host.read_counter(ALF_REG_DROP_COUNT_LO, drops_after);
  alf_log::check(late_job.seen_status == (fault == FAULT_SWAP ? ALF_ST_INPUT_LABEL :
                 ALF_ST_INPUT_TIMEOUT), $sformatf(
                 "%s: late job status %0d", name, late_job.seen_status));
  alf_log::check(bad == 0 && good == jobs_total - 1, $sformatf(
                 "%s: %0d of the %0d other jobs completed good, %0d failed", name, good,
                 jobs_total - 1, bad));
  alf_log::check(drops_after - drops_before == 1, $sformatf(
                 "%s: DROP_COUNT advanced by %0d for the late packet", name,
                 drops_after - drops_before));
endtask

task test_rep_late();
  int k = 8192;
  void'($value$plusargs("rep_k=%d", k));
  bring_up_rep();
  src.valid_pct = 30;
  late_packet_case("REP 4 packet held back", FAULT_HELD, RATE_REP4, k, k, 4, 2000, 2100, 20, 1'b0);
  expect_drops();
endtask

task test_rep_late_label();
  int k = 8192;
  void'($value$plusargs("rep_k=%d", k));
  bring_up_rep();
  src.valid_pct = 30;

  // The next job is dispatched to the one engine while the swapped one waits only if the
  // swapped job's decode bound is within LEAD_TIME (1,112 cycles at K = 4,096 and one
  // iteration, against 1,632)
  late_packet_case("REP 4 packets swapped", FAULT_SWAP, RATE_REP4, k, 4096, 1, 2000, 0, 20, 1'b0);
  expect_drops();
endtask

// The bit stream carries K/64 beats whatever the REP, so the timeout is scaled to them
task test_rep_late_bits();
  bring_up_rep();
  bits.valid_pct = 30;
  late_packet_case("bit-stream packet held back", FAULT_HELD, RATE_REP4, 8192, 8192, 1, 300, 330,
                   20, 1'b1);
  expect_all_drops();
endtask

// REP = 3: runs that straddle beats on the 1/3 masks, and partial last beats on the 8/9
// masks, on both streams, across scales and saturated inputs
task test_rep_straddle();
  int sizes[4] = '{128, 256, 384, 640};
  int scales[4] = '{16, 255, 0, 3};
  alf_job e;
  bring_up_rep();
  foreach (sizes[n]) begin
    alf_job j = job(n % 4, sizes[n], 0, RATE_REP3_HIGH, 4, 0, 500);
    j.llr_scale = 5;
    host.submit(j);
    j = job((n + 1) % 4, sizes[n] * 2, 0, RATE_REP3, 4, n == 3 ? 4 : 0, 100);
    j.llr_scale = scales[n];
    host.submit(j);
    e = enc_job((n + 2) % 4, sizes[n], 0, RATE_REP3_HIGH);
    host.submit(e);
    e = enc_job((n + 3) % 4, sizes[n], 0, RATE_REP3);
    host.submit(e);
  end

  // Saturated copies with both signs, and sums at the ends of their range
  for (int mode = 3; mode <= 5; mode++) begin
    alf_job j = job(mode % 4, 512, 0, mode == 4 ? RATE_REP3 : RATE_REP4, 4, mode);
    j.llr_scale = mode == 3 ? 255 : 2;
    host.submit(j);
  end
  finish_enc();
  foreach (hx.enc_models[tag])
    if (cod.plans.exists(tag) && cod.plans[tag].rep_count() > 1) check_repeated_model(cod.plans[tag]);
endtask

// Short and long packets at REP = 2 and 3, ending inside a run and on a run boundary, each
// followed by a good job
task test_rep_short_long();
  fault_e faults[6] = '{FAULT_SHORT, FAULT_SHORT, FAULT_SHORT, FAULT_LONG, FAULT_LONG, FAULT_LONG};
  int amounts[6] = '{1, 2, 129, 1, 2, 64};
  bring_up_rep();
  set_timeout_all(1500);
  foreach (faults[i]) begin
    alf_job bad = job(i % 4, 512, 0, i % 2 == 0 ? RATE_REP2 : RATE_REP3, 3, 0, 300);
    bad.fault = faults[i];
    bad.fault_amount = amounts[i];
    host.submit(bad);
    host.submit(job(i % 4, 512, 0, RATE_REP2, 3, 0, 300));
  end
  wait_done();
  expect_drops();
endtask

// Steady-state encode rate at K = 8,192 at REP 2 and 4 on the 1/3 masks, against the bound
// of the 128-bit coded stream. These are reported, not targets.
task test_enc_throughput_rep();
  int rates[2] = '{RATE_REP2, RATE_REP4};
  int blocks = 8;
  bring_up_rep();
  bits.valid_pct = 100;
  bits.req_ready_pct = 100;
  bits.back_to_back = 1'b1;
  cod.ready_pct = 100;
  cod.hold_chance = 0;
  foreach (rates[r]) begin
    alf_job sent[$];
    int finished;
    int rep;
    real cycles_per_block;
    real bound_cycles;
    real gbps;
    for (int i = 0; i < blocks; i++) begin
      alf_job j = enc_job(0, 8192, 0, rates[r]);
      host.submit(j);
      sent.push_back(j);
    end
    wait_done();
    rep = sent[0].rep_count();
    finished = 0;
    foreach (sent[i])
    if (sent[i].seen_status == ALF_ST_OK && cod.last_beat_cycle.exists(sent[i].tag)) finished++;
    if (finished < blocks) begin
      alf_log::fail($sformatf("encode throughput at REP %0d not measured, %0d of %0d blocks sent",
                              rep, finished, blocks));
      continue;
    end
    cycles_per_block = real'(cod.last_beat_cycle[sent[blocks-1].tag] -
                             cod.last_beat_cycle[sent[1].tag]) / real'(blocks - 2);
    bound_cycles = real'(3 * 8192 * rep) / 128.0;
    gbps = 8192.0 / cycles_per_block * 0.533;
    alf_log::note($sformatf(
                  "encode throughput at R = 1/%0d (REP %0d): %.1f cycles per block over %0d blocks, %.2f Gb/s at 533 MHz (coded stream bound %.0f cycles, %.2f Gb/s)",
                  3 * rep, rep, cycles_per_block, blocks - 2, gbps, bound_cycles,
                  8192.0 / bound_cycles * 0.533));
    alf_log::check(cycles_per_block >= bound_cycles, $sformatf(
                   "encode at REP %0d takes %.1f cycles per block, no fewer than the %.0f beats of its coded block",
                   rep, cycles_per_block, bound_cycles));
  end
  finish_enc();
endtask

// Stream-bound decode rate at K = 8,192, R = 1/6 or 1/12, 6 iterations, early termination
// off, behind a 200-cycle memory, timed by record offers. Reported, not a target.
task test_throughput_rep(int rate);
  int total = 16;
  int first = 4;
  int last = 12;
  int decoded = 0;
  int rep;
  real bits_per_cycle;
  real gbps;
  real bound;
  alf_job sent[$];
  bring_up_rep();
  mem.read_latency = 200;
  mem.set_backpressure(100);
  src.valid_pct = 100;
  src.req_ready_pct = 100;
  for (int i = 0; i < total; i++) begin
    alf_job j = job(0, 8192, 0, rate, 6, 0, 300);
    j.et = 1'b0;
    j.llr_scale = 4;
    host.submit(j);
    sent.push_back(j);
  end
  wait_done();
  rep = sent[0].rep_count();
  foreach (sent[i]) if (decoded_status(sent[i].seen_status)) decoded++;
  if (sb.cpl_cycles.size() < last || decoded < total) begin
    alf_log::fail($sformatf("decode throughput at REP %0d not measured, %0d of %0d jobs completed and %0d decoded",
                            rep, sb.cpl_cycles.size(), total, decoded));
    return;
  end
  bits_per_cycle = real'((last - first) * 8192) / real'(sb.cpl_cycles[last-1] - sb.cpl_cycles[first-1]);
  gbps = bits_per_cycle * 0.533;
  bound = 8192.0 / real'(3 * 8192 * rep / 64) * 0.533;
  alf_log::note($sformatf(
                "decode throughput at R = 1/%0d (REP %0d): %0d blocks in %0d cycles, %.2f bits per cycle, %.2f Gb/s at 533 MHz (LLR stream bound %.2f Gb/s)",
                3 * rep, rep, last - first, sb.cpl_cycles[last-1] - sb.cpl_cycles[first-1],
                bits_per_cycle, gbps, bound));
endtask

task run_rep_test(output bit found);
  found = 1'b1;
  case (test_name)
    "rep_closed_loop": test_rep_closed_loop();
    "rep_harq_scale": test_rep_harq_scale();
    "rep_late": test_rep_late();
    "rep_late_label": test_rep_late_label();
    "rep_late_bits": test_rep_late_bits();
    "rep_straddle": test_rep_straddle();
    "rep_short_long": test_rep_short_long();
    "enc_throughput_rep": test_enc_throughput_rep();
    "throughput_rep2": test_throughput_rep(RATE_REP2);
    "throughput_rep4": test_throughput_rep(RATE_REP4);
    default: found = 1'b0;
  endcase
endtask
