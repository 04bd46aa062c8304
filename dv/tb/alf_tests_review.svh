// Directed tests of later review findings, included in alf_env

// Wait until the job's request has been accepted on its stream
task wait_request(alf_job job, output bit ok);
  int waited = 0;
  while (job.req_cycle < 0 && job.done_cycle < 0 && waited < 20000) begin
    @(posedge ctl.clk);
    waited++;
  end
  ok = job.req_cycle >= 0;
  alf_log::check(ok, $sformatf("request of tag 0x%08h issued", job.tag));
endtask

// Wait until the request of the stream is offered and held
task wait_request_offered(bit bit_stream, output bit ok);
  int waited = 0;
  while (!(bit_stream ? src.vif.bit_req_valid : src.vif.llr_req_valid) && waited < 20000) begin
    @(posedge ctl.clk);
    waited++;
  end
  ok = bit_stream ? src.vif.bit_req_valid : src.vif.llr_req_valid;
  alf_log::check(ok, $sformatf("%s request offered", bit_stream ? "bit" : "LLR"));
endtask

// Queue a packet with the ID of the last request accepted on the LLR stream and the check word
// that the given EPOCH would give it
task inject_llr_epoch(alf_job job, int epoch);
  alf_llr_src::inject_t packet;
  packet.id = job.req_id;
  packet.check = check_word_of(epoch, src.requests_since_reset - 1);
  packet.llrs = job.tx_len;
  src.inject_q.push_back(packet);
endtask

task inject_bit_epoch(alf_job job, int epoch);
  alf_bit_src::inject_t packet;
  packet.id = job.req_id;
  packet.check = check_word_of(epoch, bits.requests_since_reset - 1);
  packet.beats = job.k / 64;
  bits.inject_q.push_back(packet);
endtask

// The check word takes EPOCH when the job enters the request table (SR-4). The stream sources
// check every request against the EPOCH expected for it, and a packet that carries the check
// word of another EPOCH ahead of the right one must be drained and counted.
task test_sr4_epoch();
  int epochs[3];
  alf_job decode;
  alf_job encode;
  bit ok;
  bring_up();
  set_timeout_all(3000);
  src.valid_pct = 100;
  bits.valid_pct = 100;
  epochs[0] = host.epoch;
  epochs[1] = epochs[0] ^ 'hA5;
  epochs[2] = epochs[1] ^ 'h3C;

  // Traffic under the first EPOCH
  host.submit(job(0, 512, 0, 0, 3, 0, 400));
  host.submit(enc_job(1, 512));
  finish_enc();

  // Change EPOCH while no request waits, then a packet of the old EPOCH first
  alf_log::note("EPOCH changed with no request waiting");
  host.set_epoch(epochs[1]);
  src.hold = 1'b1;
  bits.hold = 1'b1;
  decode = job(0, 512, 0, 1, 3, 0, 400);
  encode = enc_job(2, 1024, 0, 2);
  host.submit(decode);
  host.submit(encode);
  wait_request(decode, ok);
  if (ok) inject_llr_epoch(decode, epochs[0]);
  wait_request(encode, ok);
  if (ok) inject_bit_epoch(encode, epochs[0]);
  src.hold  = 1'b0;
  bits.hold = 1'b0;
  finish_enc();

  // Change EPOCH while a request of each stream is offered and held. Both requests entered
  // their tables before the change, so they keep the old EPOCH.
  alf_log::note("EPOCH changed while both requests are offered");
  src.req_ready_pct = 0;
  bits.req_ready_pct = 0;
  src.hold = 1'b1;
  bits.hold = 1'b1;
  decode = job(1, 1024, 0, 2, 3, 0, 600);
  encode = enc_job(3, 512, 0, 1);
  host.submit(decode);
  host.submit(encode);
  wait_request_offered(1'b0, ok);
  wait_request_offered(1'b1, ok);
  host.wr(ALF_REG_EPOCH, epochs[2]);
  wait_cycles(40);
  src.req_ready_pct  = 100;
  bits.req_ready_pct = 100;
  wait_request(decode, ok);
  if (ok) inject_llr_epoch(decode, epochs[2]);
  wait_request(encode, ok);
  if (ok) inject_bit_epoch(encode, epochs[2]);
  host.epoch = epochs[2];
  src.epoch  = epochs[2];
  bits.epoch = epochs[2];
  src.hold   = 1'b0;
  bits.hold  = 1'b0;
  finish_enc();

  // Jobs taken after the change carry the new EPOCH
  alf_log::note("jobs after the change");
  src.hold = 1'b1;
  bits.hold = 1'b1;
  decode = job(2, 512, 0, 0, 3, 0, 400);
  encode = enc_job(0, 256);
  host.submit(decode);
  host.submit(encode);
  wait_request(decode, ok);
  if (ok) inject_llr_epoch(decode, epochs[1]);
  wait_request(encode, ok);
  if (ok) inject_bit_epoch(encode, epochs[1]);
  src.hold  = 1'b0;
  bits.hold = 1'b0;
  finish_enc();
  expect_all_drops();
endtask

// A reset before the invalidating header write of a storing job leaves the destination as it
// was, here a valid earlier commit, and the source untouched (SR-9). The write is held on its
// address channel, or on its data channel after the address was taken.
task test_sr9_reset_store(int format = 0);
  longint unsigned source;
  longint unsigned dests[2];
  longint unsigned spare;
  string cases[3] = '{
      "store only, address held",
      "combine and store, address held",
      "store only, data held"
  };
  alf_job j;
  int drops;
  bring_up();
  set_timeout_all(3000);
  source = hx.alloc_harq();
  foreach (dests[i]) dests[i] = hx.alloc_harq();
  spare = hx.alloc_harq();
  hx.harq_prefill(source, 1, 1024, 0, 2, 0, 111, format);
  hx.harq_prefill(dests[0], 1, 1024, 0, 5, 0, 112, format);
  hx.harq_prefill(dests[1], 1, 1024, 0, 7, 0, 113, format);

  foreach (cases[c]) begin
    longint unsigned dst = dests[c%2];
    chandle kept_dst = hx.copy_image(dst);
    chandle kept_src = hx.copy_image(source);
    int offers = port_mon.header_offer.exists(dst) ? port_mon.header_offer[dst].size() : 0;
    int waited = 0;
    alf_log::note({"reset before the invalidating write: ", cases[c]});

    // Hold the write until the reset
    if (c == 2) mem.w_hold_until = longint'(now_cycle) + 1_000_000;
    else mem.aw_hold_until = longint'(now_cycle) + 1_000_000;
    j = harq_tx(c, 1024, c, c == 1 ? source : 0, dst, -1, 300, 0, format);
    host.submit(j);
    while ((!port_mon.header_offer.exists(
        dst
    ) || port_mon.header_offer[dst].size() == offers) && waited < 20000) begin
      @(posedge ctl.clk);
      waited++;
    end
    alf_log::check(waited < 20000, $sformatf("%s: invalidating header write offered", cases[c]));
    wait_cycles(200);
    alf_log::check(j.req_cycle < 0, $sformatf(
                   "%s: no input request before the invalidating write has its response", cases[c]
                   ));
    reset_and_touch(drops);
    mem.aw_hold_until = 0;
    mem.w_hold_until  = 0;

    // Neither buffer was written
    hx.restore_image(dst, kept_dst, 1'b1, 1024);
    hx.restore_image(source, kept_src, 1'b1, 1024);
    hx.check_harq(dst, $sformatf("%s: destination after reset", cases[c]));
    hx.check_harq(source, $sformatf("%s: source after reset", cases[c]));
    wait_cycles(50);
    host.read_counter(ALF_REG_DROP_COUNT_LO, drop_count);
    alf_log::check(drop_count == drops, $sformatf(
                   "DROP_COUNT %0d after one bit-stream packet without a job", drop_count));
    host.wr(ALF_REG_DROP_COUNT_LO, 0);
    src.packets_drained  = 0;
    bits.packets_drained = 0;
    reprogram();
    set_timeout_all(3000);
  end

  // The earlier commits are still valid, so retransmissions combine with them
  host.submit(harq_tx(0, 1024, 1, dests[0], spare, -1, 300, 0, format));
  wait_done();
  host.submit(harq_tx(1, 1024, 2, dests[1], source, -1, 300, 0, format));
  wait_done();
  hx.check_harq(spare, "destination of a retransmission on the first kept commit");
  hx.check_harq(source, "destination of a retransmission on the second kept commit");
  foreach (dests[i]) hx.check_harq(dests[i], $sformatf("kept commit %0d at the end", i));
  check_counters = 1'b1;
endtask

// Mark a job whose buffers overlap, and submit it
task submit_overlapping(alf_job job, ref alf_job jobs[$]);
  job.undefined_outcome = 1'b1;

  // A combining job whose source header is overwritten may fail its header check, and its
  // reference point is then its first header access
  if (job.harq_combine) job.harq_header_fail = 1'b1;
  host.submit(job);
  jobs.push_back(job);
endtask

// Overlapping output and HARQ buffers leave memory undefined (HS-12), but every job completes
// exactly once within the latency bound, and clean jobs afterwards decode exactly
task test_hs12_overlap();
  longint unsigned areas[6];
  longint unsigned source;
  longint unsigned dest;
  alf_job overlapping[$];
  alf_job j;
  bring_up();
  set_timeout_all(4000);
  foreach (areas[i]) areas[i] = hx.alloc_harq();
  hx.harq_prefill(areas[1], 1, 1024, 0, 1, 0, 121);
  hx.harq_prefill(areas[3], 1, 1024, 0, 2, 0, 122);
  hx.harq_prefill(areas[4], 1, 1024, 0, 3, 0, 123);

  // Output inside the job's own destination, and inside its own source
  j = harq_tx(0, 1024, 0, 0, areas[0], -1, 300);
  j.out_addr = areas[0] + 64 * 10;
  submit_overlapping(j, overlapping);
  j = harq_tx(1, 1024, 1, areas[1], 0, -1, 300);
  j.out_addr = areas[1] + 64 * 4;
  submit_overlapping(j, overlapping);

  // Two destinations under different bases whose ranges overlap
  submit_overlapping(harq_tx(2, 1024, 2, 0, areas[2], -1, 300), overlapping);
  submit_overlapping(harq_tx(3, 1024, 0, 0, areas[2] + 64 * 20, -1, 300), overlapping);

  // A source that another job stores into under another base
  submit_overlapping(harq_tx(0, 1024, 1, areas[3], 0, -1, 300), overlapping);
  submit_overlapping(harq_tx(1, 1024, 2, 0, areas[3] + 64 * 8, -1, 300), overlapping);

  // An output over another job's source header
  j = job(2, 256, 0, 0, 3, 0, 400);
  j.out_addr = areas[4];
  submit_overlapping(j, overlapping);
  submit_overlapping(harq_tx(3, 1024, 0, areas[4], 0, -1, 300), overlapping);

  // Two outputs at one address, and a destination over another job's output
  j = job(0, 512, 0, 1, 3, 0, 400);
  j.out_addr = areas[5];
  submit_overlapping(j, overlapping);
  j = job(1, 1024, 0, 0, 3, 0, 400);
  j.out_addr = areas[5];
  submit_overlapping(j, overlapping);
  submit_overlapping(harq_tx(2, 512, 1, 0, areas[5] + 64, -1, 300), overlapping);
  wait_done();
  foreach (overlapping[i])
    alf_log::note($sformatf(
                  "overlapping job %0d (tag 0x%08h): status %0d",
                  i,
                  overlapping[i].tag,
                  overlapping[i].seen_status
                  ));
  alf_log::note($sformatf("%0d writes landed in overlapping buffers", sbx.undefined_writes));

  // Clean jobs on fresh buffers
  source = hx.alloc_harq();
  dest   = hx.alloc_harq();
  hx.harq_prefill(source, 1, 1024, 0, 4, 0, 124);
  host.submit(harq_tx(0, 1024, 1, source, dest, -1, 300));
  host.submit(job(1, 1024, 0, 0, 4, 0, 300));
  host.submit(enc_job(2, 1024));
  finish_enc();
  hx.check_harq(dest, "destination of a clean job after the overlapping ones");
  hx.check_harq(source, "source of a clean job after the overlapping ones");
endtask

// Wait until DQ_CONS of the queue has moved past every slot submitted so far
task wait_fetched(int q, output bit ok);
  int unsigned value;
  int waited = 0;
  do begin
    wait_cycles(20);
    waited += 20;
    host.rd(alf_q_reg(q, ALF_Q_DQ_CONS), value);
  end while (int'(value) != host.dq_prod[q] && waited < 20000);
  ok = int'(value) == host.dq_prod[q];
  alf_log::check(ok, $sformatf(
                 "queue %0d DQ_CONS %0d reaches DQ_PROD %0d", q, value, host.dq_prod[q]));
endtask

// Hold the one engine of the reduced build with a long job, so that later decode jobs are
// fetched and wait at the head of their queues
task hold_engine(int q, output alf_job long_job);
  host.wr(ALF_REG_LEAD_TIME, 0);
  long_job = job(q, 4096, 0, 0, 8, 0, 300);
  host.submit(long_job);
  while (long_job.req_cycle < 0 && long_job.done_cycle < 0) @(posedge ctl.clk);
endtask

// A descriptor slot rewritten after DQ_CONS passed it: the block uses the contents it read.
// The rewritten descriptors name other tags, sizes, buffers and operations, so any use of
// them shows in the records or as a write outside every buffer.
task test_desc_rewrite();
  alf_job long_job;
  alf_job waiting[$];
  alf_job other;
  bit ok;
  bring_up();
  hold_engine(3, long_job);
  for (int i = 0; i < 4; i++) begin
    alf_job j = job(i % 2, i < 3 ? 512 + 128 * i : 1024, 0, i % 3, 3, 0, 400);
    waiting.push_back(j);
    host.submit(j);
  end
  wait_fetched(0, ok);
  wait_fetched(1, ok);
  alf_log::check(long_job.done_cycle < 0, "descriptors fetched while the engine is busy");

  // Rewrite every fetched slot
  foreach (waiting[i]) begin
    other = host.new_job(waiting[i].q);
    other.k = 1024;
    other.max_iter = 2;
    other.out_addr = host.alloc_buffer(64 + 1024 / 8);
    case (i)
      0: other.op = ALF_OP_ENCODE;
      1: begin
        other.harq_store = 1'b1;
        other.harq_dst   = hx.alloc_harq();
      end
      2: other.rate = 1;
      default: other.pset = 5;
    endcase
    mem.write_line(host.dq_base[waiting[i].q] + 64 * longint'(waiting[i].slot), other.encode());
  end
  host.wr(ALF_REG_LEAD_TIME, ALF_LEAD_TIME_RESET);
  wait_done();
  foreach (waiting[i])
    alf_log::check(decoded_status(waiting[i].seen_status), $sformatf(
                   "rewritten slot %0d of queue %0d decoded as read, status %0d",
                   waiting[i].slot,
                   waiting[i].q,
                   waiting[i].seen_status
                   ));
endtask

// With every completion slot reserved the block dispatches nothing more and never writes a
// slot that software has not consumed, and it resumes once software consumes the records
task test_cq_full();
  alf_job jobs[$];
  int unsigned value;
  int requests;
  bring_up(4, 2);
  host.stop_polling();
  host.ignore_cq_room = 1'b1;
  requests = src.requests_total;
  for (int i = 0; i < 8; i++) begin
    alf_job j = job(0, 256, 0, i % 3, 2, 0, 400);
    jobs.push_back(j);
    host.submit(j);
  end
  host.submit(enc_job(0, 256));
  wait_cycles(20000);
  host.rd(alf_q_reg(0, ALF_Q_CQ_PROD), value);
  alf_log::check(value == 3, $sformatf("CQ_PROD %0d with a ring of 4 records never consumed", value
                 ));
  alf_log::check(src.requests_total - requests == 3, $sformatf(
                 "%0d requests issued with 3 completion slots free", src.requests_total - requests
                 ));
  host.poll_enable = 1'b1;
  finish_enc();
  host.ignore_cq_room = 1'b0;
  foreach (jobs[i])
    alf_log::check(decoded_status(jobs[i].seen_status), $sformatf(
                   "job %0d decoded after the ring drained, status %0d", i, jobs[i].seen_status));
endtask

// Clearing ENABLE stops fetch and dispatch of the queue, and its fetched descriptors stay
// queued while the other queues run on
task test_queue_disable();
  alf_job long_job;
  alf_job fetched[$];
  alf_job later[$];
  alf_job others[$];
  int unsigned value;
  bit ok;
  bring_up();
  hold_engine(3, long_job);
  for (int i = 0; i < 3; i++) begin
    alf_job j = job(1, 512, 0, i, 3, 0, 400);
    fetched.push_back(j);
    host.submit(j);
  end
  wait_fetched(1, ok);
  host.enable_queue(1, 1'b0);
  for (int i = 0; i < 2; i++) begin
    alf_job j = job(1, 256, 0, 0, 2, 0, 400);
    later.push_back(j);
    host.submit(j);
  end
  host.wr(ALF_REG_LEAD_TIME, ALF_LEAD_TIME_RESET);
  for (int i = 0; i < 3; i++) begin
    alf_job j = job(2, 512, 0, i, 3, 0, 400);
    others.push_back(j);
    host.submit(j);
  end
  host.submit(enc_job(0, 512));

  // The other queues complete, and queue 1 does not move
  for (int waited = 0; waited < 100_000; waited += 100) begin
    if (sb.expected[0].size() == 0 && sb.expected[2].size() == 0 && sb.expected[3].size() == 0)
      break;
    wait_cycles(100);
  end
  alf_log::check(
      sb.expected[0].size() == 0 && sb.expected[2].size() == 0 && sb.expected[3].size() == 0,
      "the enabled queues complete");
  wait_cycles(3000);
  foreach (fetched[i])
    alf_log::check(fetched[i].req_cycle < 0, $sformatf(
                   "fetched descriptor %0d of the disabled queue not dispatched", i));
  foreach (later[i])
    alf_log::check(later[i].fetch_cycle < 0, $sformatf(
                   "descriptor %0d written while the queue is disabled not fetched", i));
  host.rd(alf_q_reg(1, ALF_Q_DQ_CONS), value);
  alf_log::check(int'(value) == fetched[2].slot + 1, $sformatf(
                 "DQ_CONS %0d of the disabled queue", value));
  host.rd(alf_q_reg(1, ALF_Q_STATUS), value);
  alf_log::check(value == ALF_Q_STATUS_BUSY, $sformatf(
                 "Q_STATUS 0x%0h of the disabled queue with descriptors queued", value));

  // Enabled again, the queue completes in ring order
  host.enable_queue(1, 1'b1);
  finish_enc();
  host.rd(alf_q_reg(1, ALF_Q_STATUS), value);
  alf_log::check(value == 0, $sformatf("Q_STATUS 0x%0h once the queue is empty", value));
endtask

// Two STORE jobs with one destination run one after the other: the second is dispatched only
// after the first has left flight, so the first's commit reaches memory before the second's
// invalidating header, and the buffer ends with the second job's commit
task test_store_same_dst();
  longint unsigned dest;
  longint unsigned source;
  alf_job first;
  alf_job second;
  int expected[$] = '{0, 1, 0, 1};
  int seen[$];
  bring_up();
  dest   = hx.alloc_harq();
  source = hx.alloc_harq();
  hx.harq_prefill(source, 1, 2048, 0, 3, 0, 131);
  sbx.keep_busy_dst = 1'b1;

  // The later job sits on a higher-priority queue and also combines
  first = harq_tx(2, 2048, 2, 0, dest, -1, 300);
  host.submit(first);
  while (first.req_cycle < 0 && first.done_cycle < 0) @(posedge ctl.clk);
  second = harq_tx(1, 2048, 0, source, dest, -1, 300);
  host.submit(second);
  wait_done();
  sbx.keep_busy_dst = 1'b0;
  if (sbx.dst_header_valid.exists(dest)) seen = sbx.dst_header_valid[dest];
  alf_log::check(seen == expected, $sformatf(
                 "header writes of the destination in memory order %p, expected %p", seen, expected
                 ));
  hx.check_harq(dest, "destination written by two STORE jobs in turn");
  hx.check_harq(source, "source of the second STORE job");
endtask

// Packets without a job drained on both streams in the same cycles: DROP_COUNT advances by
// two for each such pair, so it ends at the number of packets sent on both streams
task test_drop_both();
  bring_up();
  set_timeout_all(2000);
  src.valid_pct  = 100;
  bits.valid_pct = 100;
  for (int round = 0; round < 16; round++) begin
    int beats = 1 + round % 4;
    src.inject_unknown(40 + round, 64 * beats);
    bits.inject_unknown(40 + round, beats);
    while (src.inject_q.size() > 0 || bits.inject_q.size() > 0) @(posedge ctl.clk);
    wait_cycles(10);
  end
  wait_cycles(50);
  expect_all_drops();

  // Both streams still serve jobs afterwards
  host.submit(job(0, 512, 0, 0, 3, 0, 400));
  host.submit(enc_job(1, 512));
  finish_enc();
  expect_all_drops();
endtask

// Wait until the stream has been ready for the given count since the job's request
task wait_counted_since(alf_job job, int cycles);
  while (src.ready_count - job.req_ready_count < longint'(cycles)) @(posedge ctl.clk);
endtask

// Counted cycles of the bit stream since the job's request handshake
function longint bit_counted_since(alf_job job);
  return longint'(port_mon.bit_ready_total) -
      longint'(port_mon.ready_at(port_mon.index_of(job.req_cycle), 1'b1));
endfunction

// Write INPUT_TIMEOUT while the job's request is timed, and time the job by the new value
task write_timeout_now(alf_job job, int cycles);
  host.wr(ALF_REG_INPUT_TIMEOUT, cycles);
  host.timeout_cycles = cycles;
  src.timeout_cycles  = cycles;
  bits.timeout_cycles = cycles;
  job.timeout_at_req  = cycles;
endtask

// Leave a request unanswered until its job completes, then let the source go on
task drop_unanswered(alf_job job);
  while (job.done_cycle < 0 && sb.pending() > 0) @(posedge ctl.clk);
  if (src.reqs.size() > 0 && src.reqs[0].tag == job.tag) void'(src.reqs.pop_front());
  src.hold = 1'b0;
endtask

// A write to INPUT_TIMEOUT while a request is timed applies to that request from the write
// response on, with the cycles it has already counted (SR-3). Lowered below the count, the job
// fails at once, lowered above it the job fails at the new limit, and raised, a packet after
// the old limit is taken.
task test_sr3_timeout_write();
  alf_job j;
  bit ok;
  longint limit_cycle;
  longint count;
  bring_up();
  set_timeout_all(20000);
  src.valid_pct = 100;

  alf_log::note("INPUT_TIMEOUT lowered below the count");
  src.hold = 1'b1;
  j = job(0, 512, 0, 0, 3, 0, 400);
  j.fault = FAULT_UNANSWERED;
  host.submit(j);
  wait_request(j, ok);
  wait_counted_since(j, 1000);

  // The count has passed the new limit, so the reference point is the write
  count = src.ready_count - j.req_ready_count;
  write_timeout_now(j, 200);
  j.timeout_at_req = int'(count);
  drop_unanswered(j);
  host.submit(job(0, 512, 0, 1, 3, 0, 400));
  wait_done();

  alf_log::note("INPUT_TIMEOUT lowered above the count");
  set_timeout_all(20000);
  src.hold = 1'b1;
  j = job(1, 512, 0, 0, 3, 0, 400);
  j.fault = FAULT_UNANSWERED;
  host.submit(j);
  wait_request(j, ok);
  wait_counted_since(j, 300);
  write_timeout_now(j, 1000);
  drop_unanswered(j);
  limit_cycle = port_mon.ready_deadline(j.req_cycle, 1000);
  alf_log::check(limit_cycle >= 0 && j.cpl_cycle > limit_cycle, $sformatf(
                 "record offered at %0d, after the new limit at %0d", j.cpl_cycle, limit_cycle));
  host.submit(job(1, 512, 0, 2, 3, 0, 400));
  wait_done();

  alf_log::note("INPUT_TIMEOUT raised");
  set_timeout_all(300);
  src.hold = 1'b1;
  j = job(2, 512, 0, 2, 3, 0, 400);
  host.submit(j);
  wait_request(j, ok);
  wait_counted_since(j, 100);
  write_timeout_now(j, 4000);
  wait_counted_since(j, 1000);
  src.hold = 1'b0;
  wait_done();
  alf_log::check(decoded_status(j.seen_status), $sformatf(
                 "packet sent after the old limit decoded, status %0d", j.seen_status));
  host.submit(job(3, 512, 0, 0, 3, 0, 400));
  wait_done();

  // The bit stream is timed by the same register
  alf_log::note("INPUT_TIMEOUT lowered below the count of a bit request");
  set_timeout_all(20000);
  bits.hold = 1'b1;
  j = enc_job(3, 512);
  j.fault = FAULT_UNANSWERED;
  host.submit(j);
  wait_request(j, ok);
  while (bit_counted_since(j) < 1000) @(posedge ctl.clk);
  count = bit_counted_since(j);
  write_timeout_now(j, 200);
  j.timeout_at_req = int'(count);
  while (j.done_cycle < 0 && sb.pending() > 0) @(posedge ctl.clk);
  if (bits.reqs.size() > 0 && bits.reqs[0].tag == j.tag) void'(bits.reqs.pop_front());
  bits.hold = 1'b0;
  alf_log::check(j.seen_status == ALF_ST_INPUT_TIMEOUT, $sformatf(
                 "encode job failed with status %0d", j.seen_status));
  host.submit(enc_job(3, 512, 0, 1));
  finish_enc();
endtask

// DROP_COUNT across one faulty job and a good one behind it. The rest of a packet after
// INPUT_LONG is drained without being counted.
task long_case(string name, alf_job bad, alf_job good);
  longint unsigned drops_at_start;
  longint unsigned drops_at_end;
  host.read_counter(ALF_REG_DROP_COUNT_LO, drops_at_start);
  host.submit(bad);
  host.submit(good);
  finish_enc();
  host.read_counter(ALF_REG_DROP_COUNT_LO, drops_at_end);
  alf_log::check(bad.seen_status == ALF_ST_INPUT_LONG, $sformatf(
                 "%s: status %0d", name, bad.seen_status));
  alf_log::check(drops_at_end == drops_at_start, $sformatf(
                 "%s: DROP_COUNT advanced by %0d", name, drops_at_end - drops_at_start));
endtask

// The rest of a packet after INPUT_LONG is drained and not counted in DROP_COUNT (SR-5), on
// both streams, with the extra value in the TLAST beat, on a beat of its own and with further
// beats behind it
task test_sr5_long_rest();
  alf_job bad;
  alf_job following;
  longint unsigned drops_at_start;
  longint unsigned drops_at_end;
  bring_up();
  set_timeout_all(2000);
  src.valid_pct = 100;
  bits.valid_pct = 100;

  bad = job(0, 640, 0, 2, 3, 0, 400);
  bad.fault = FAULT_LONG;
  bad.fault_amount = 1;
  long_case("one LLR too many in the TLAST beat", bad, job(0, 640, 0, 2, 3, 0, 400));
  bad = job(1, 512, 0, 0, 3, 0, 400);
  bad.fault = FAULT_LONG;
  bad.fault_amount = 1;
  long_case("one LLR too many on a beat of its own", bad, job(1, 512, 0, 0, 3, 0, 400));
  bad = job(2, 512, 0, 0, 3, 0, 400);
  bad.fault = FAULT_LONG;
  bad.fault_amount = 200;
  long_case("200 LLRs too many", bad, job(2, 512, 0, 1, 3, 0, 400));

  bad = enc_job(3, 512);
  bad.fault = FAULT_LONG;
  bad.fault_amount = 1;
  long_case("one bit-stream beat too many", bad, enc_job(3, 512, 0, 1));
  bad = enc_job(0, 1024);
  bad.fault = FAULT_LONG;
  bad.fault_amount = 5;
  long_case("five bit-stream beats too many", bad, enc_job(0, 1024, 0, 2));

  // The drained rest counts as cycles without a beat for the next request, which times out
  // while it goes by. Its own packet then starts after the failure and is drained and counted.
  set_timeout_all(16);
  bad = job(1, 512, 0, 0, 3, 0, 400);
  bad.fault = FAULT_LONG;
  bad.fault_amount = 64 * 40;
  following = job(1, 128, 0, 2, 1, 0, 800);
  host.read_counter(ALF_REG_DROP_COUNT_LO, drops_at_start);
  host.submit(bad);
  host.submit(following);
  following.allowed = '0;
  following.allowed[ALF_ST_INPUT_TIMEOUT] = 1'b1;
  src.packets_drained++;
  wait_done();
  host.read_counter(ALF_REG_DROP_COUNT_LO, drops_at_end);
  alf_log::check(
      bad.seen_status == ALF_ST_INPUT_LONG && following.seen_status == ALF_ST_INPUT_TIMEOUT,
      $sformatf(
      "long packet status %0d, next job status %0d", bad.seen_status, following.seen_status));
  alf_log::check(drops_at_end - drops_at_start == 1, $sformatf(
                 "DROP_COUNT advanced by %0d across the drained rest and the late packet",
                 drops_at_end - drops_at_start
                 ));
  set_timeout_all(2000);
  host.submit(job(2, 512, 0, 0, 3, 0, 400));
  wait_done();
  expect_all_drops();
endtask

// Program set 0 with a 24-bit CRC and queue 0 alone, and write EPOCH before the queue is enabled
task sr1_program(int epoch);
  host.program_pset(0, make_pset(67, 3, 13, 27, 5, 24, 'h864CFB, 6));
  host.setup_queue(0, 4, 4);
  host.set_epoch(epoch);
  host.enable_queue(0, 1'b1);
  host.poll_enable = 1'b1;
endtask

function alf_job sr1_job(bit bit_stream);
  alf_job j;
  if (bit_stream) return enc_job(0, 128);
  j = job(0, 128, 0, 0, 4, 0, 400);
  j.et = 1'b1;
  return j;
endfunction

// Take the request of a job from what the source kept at reset, and forget the rest
function bit sr1_kept_request(bit bit_stream, alf_job owner, output alf_llr_src::req_t llr_req,
                              output alf_bit_src::req_t bit_req);
  bit found = 1'b0;
  if (bit_stream) begin
    foreach (bits.stale[i])
      if (bits.stale[i].tag == owner.tag) begin
        bit_req = bits.stale[i];
        found = 1'b1;
      end
    bits.stale.delete();
  end else begin
    foreach (src.stale[i])
      if (src.stale[i].tag == owner.tag) begin
        llr_req = src.stale[i];
        found = 1'b1;
      end
    src.stale.delete();
  end
  return found;
endfunction

// A stream source that is not reset with the block keeps the packet of a request that the reset
// abandoned, with the check word of its EPOCH. Once software has written a new EPOCH, that
// packet must be drained and counted, also when the first request after the reset has its ID
// and, under the 8-bit check word, had its check word as well (SR-1, CW-1).
task test_sr1_reset_epoch(bit bit_stream);
  string stream_name = bit_stream ? "bit" : "LLR";
  alf_job earlier[$];
  alf_job old_job;
  alf_job new_job;
  alf_llr_src::req_t llr_req;
  alf_bit_src::req_t bit_req;
  int old_id;
  int old_check;
  int new_id;
  int new_check;
  int not_ok;
  int bad_beats;
  bit ok;

  // Take request numbers 0 to 255 under EPOCH 0x20
  reset_dut();
  wait_cycles(4);
  sr1_program('h20);
  for (int i = 0; i < 256; i++) begin
    alf_job j = sr1_job(bit_stream);
    earlier.push_back(j);
    host.submit(j);
  end
  if (bit_stream) finish_enc();
  else wait_done();
  not_ok = 0;
  foreach (earlier[i]) if (earlier[i].seen_status != ALF_ST_OK) not_ok++;
  alf_log::check(not_ok == 0, $sformatf(
                 "%0d of the 256 %s-stream jobs before the reset did not complete OK", not_ok,
                 stream_name));
  host.read_counter(ALF_REG_DROP_COUNT_LO, drop_count);
  alf_log::check(drop_count == 0, $sformatf("DROP_COUNT %0d before the reset", drop_count));

  // Hold job X's packet of request 256 across a reset of six cycles
  if (bit_stream) bits.hold = 1'b1;
  else src.hold = 1'b1;
  old_job = sr1_job(bit_stream);
  host.submit(old_job);
  wait_request(old_job, ok);
  wait_cycles(20);
  alf_log::note($sformatf("job X (tag 0x%08h) has request 256, reset for six cycles", old_job.tag));
  reset_dut(6);
  if (bit_stream) begin
    bits.abandon();
    cod.abandon();
  end
  ok = sr1_kept_request(bit_stream, old_job, llr_req, bit_req);
  alf_log::check(ok, $sformatf("the %s source kept the request of job X across the reset",
                               stream_name));
  old_id = bit_stream ? bit_req.id : llr_req.id;
  old_check = bit_stream ? bit_req.check : llr_req.check;
  alf_log::check(old_id == 0 && old_check == check_word_of('h20, 256), $sformatf(
                 "request 256 carried ID 0x%02h and check word 0x%04h, expected 0x00 and 0x%04h",
                 old_id, old_check, check_word_of('h20, 256)));

  // Set up again under EPOCH 0x21 and let job Y take request 0
  wait_cycles(4);
  sr1_program('h21);
  new_job = sr1_job(bit_stream);
  host.submit(new_job);
  wait_request(new_job, ok);
  if (ok) begin
    new_id = bit_stream ? bits.reqs[0].id : src.reqs[0].id;
    new_check = bit_stream ? bits.reqs[0].check : src.reqs[0].check;
  end
  alf_log::check(ok && new_id == old_id && new_check == check_word_of('h21, 0), $sformatf(
                 "request 0 after the reset carries ID 0x%02h and check word 0x%04h, expected 0x%02h and 0x%04h",
                 new_id, new_check, old_id, check_word_of('h21, 0)));

  // Send X's whole packet with its own TUSER, then Y's packet. Under the 8-bit check word both
  // requests carried 0x7B, so X's packet would have been taken as Y's input.
  wait_cycles(1);
  bad_beats = cod.beats_bad;
  if (bit_stream) begin
    bits.inject_request(bit_req);
    bits.hold = 1'b0;
    finish_enc();
  end else begin
    src.inject_request(llr_req);
    src.hold = 1'b0;
    wait_done();
  end
  alf_log::note($sformatf("job Y completed with status %0d",
                          new_job.seen_status));
  alf_log::check(new_job.seen_status == ALF_ST_OK, $sformatf(
                 "job Y completed with status %0d", new_job.seen_status));

  // Compare Y's result with its own block, beside the scoreboard's check
  if (bit_stream) begin
    int same_words = 0;
    for (int b = 0; b < new_job.k / 64; b++)
      if (alf_dpi_enc_in_word(hx.enc_models[old_job.tag], b) ==
          alf_dpi_enc_in_word(hx.enc_models[new_job.tag], b))
        same_words++;
    alf_log::check(same_words < new_job.k / 64, "jobs X and Y carry different information bits");
    alf_log::note($sformatf("job Y sent %0d coded beats, %0d of them unlike its model",
                            cod.received.exists(new_job.tag) ? cod.received[new_job.tag] : 0,
                            cod.beats_bad - bad_beats));
    alf_log::check(cod.beats_bad == bad_beats && cod.received.exists(new_job.tag) &&
                   cod.received[new_job.tag] == alf_dpi_enc_beats(hx.enc_models[new_job.tag]),
                   $sformatf("job Y sent %0d coded beats, %0d of them unlike its model",
                             cod.received.exists(new_job.tag) ? cod.received[new_job.tag] : 0,
                             cod.beats_bad - bad_beats));
  end else begin
    int own_errors = 0;
    int old_errors = 0;
    for (int i = 0; i < new_job.k; i++) begin
      byte unsigned value = mem.read_byte(new_job.out_addr + 64 + longint'(i / 8));
      if (value[i%8] != new_job.hd_bytes[i/8][i%8]) own_errors++;
      if (value[i%8] != old_job.info_bytes[i/8][i%8]) old_errors++;
    end
    alf_log::note($sformatf("job Y's hard decisions differ from its model in %0d bits and from job X's block in %0d",
                            own_errors, old_errors));
    alf_log::check(own_errors == 0 && old_errors > 0, $sformatf(
                   "job Y's hard decisions differ from its model in %0d bits and from job X's block in %0d",
                   own_errors, old_errors));
  end

  // Count X's packet as drained
  host.read_counter(ALF_REG_DROP_COUNT_LO, drop_count);
  alf_log::note($sformatf("DROP_COUNT %0d after job X's packet", drop_count));
  alf_log::check(drop_count == 1, $sformatf(
                 "DROP_COUNT %0d after job X's %s packet, expected 1", drop_count, stream_name));
endtask

task run_review_test(output bit found);
  found = 1'b1;
  case (test_name)
    "sr4_epoch": test_sr4_epoch();
    "sr9_reset_store": test_sr9_reset_store();
    "hs12_overlap": test_hs12_overlap();
    "desc_rewrite": test_desc_rewrite();
    "cq_full": test_cq_full();
    "queue_disable": test_queue_disable();
    "store_same_dst": test_store_same_dst();
    "drop_both": test_drop_both();
    "sr3_timeout_write": test_sr3_timeout_write();
    "sr5_long_rest": test_sr5_long_rest();
    "sr1_reset_epoch": test_sr1_reset_epoch(1'b0);
    "sr1_reset_epoch_bits": test_sr1_reset_epoch(1'b1);
    default: found = 1'b0;
  endcase
endtask
