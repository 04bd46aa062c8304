// Stream matcher tests of the design review findings, included in alf_env

function alf_job matcher_job(int q, int k, fault_e fault, int rate = 0);
  alf_job j = job(q, k, 0, rate, 2, 0, 400);
  j.fault = fault;
  return j;
endfunction

// Beats in the last counted cycle of the timeout are taken, and a beat one cycle later is not
// (MR-2). Combining jobs behind a slow memory stall the matcher's output meanwhile.
task test_match_timer();
  int timeouts[2] = '{4, 7};
  longint unsigned stored;
  alf_job j;
  bring_up();
  src.valid_pct = 100;
  foreach (timeouts[t]) begin
    alf_log::note($sformatf("INPUT_TIMEOUT %0d", timeouts[t]));
    host.set_timeout(timeouts[t]);
    mem.read_latency = 20;
    mem.r_valid_pct = 80;

    // Store the source buffer of the combining jobs
    stored = hx.alloc_harq();
    host.submit(harq_tx(0, 1024, 2, 0, stored, -1, 400));
    wait_done();

    // Paced packets of plain and combining jobs, back to back
    mem.read_latency = 200;
    mem.r_valid_pct  = 30;
    for (int r = 0; r < 3; r++) begin
      j = harq_tx(r, 1024, r, stored, 0, -1, 400);
      j.fault = FAULT_PACED;
      host.submit(j);
      host.submit(matcher_job((r + 1) % 4, 512, FAULT_PACED, r));
    end
    wait_done();

    // One beat past the timeout, alone, because the next request's timer would run while the
    // rest of the packet is drained
    host.submit(matcher_job(1, 512, FAULT_PACED_LATE));
    wait_done();
    j = harq_tx(2, 1024, 0, stored, 0, -1, 400);
    j.fault = FAULT_PACED_LATE;
    host.submit(j);
    wait_done();
  end
  mem.read_latency = 20;
  mem.r_valid_pct  = 80;
  expect_drops();
endtask

// A beat in the last counted cycle that ends the packet short, cuts it with another TUSER or
// answers a later request decides the status instead of the timeout (MR-5)
task test_match_last_cycle();
  bring_up();
  host.set_timeout(300);
  host.submit(matcher_job(0, 512, FAULT_LAST_SHORT));
  wait_done();
  host.submit(matcher_job(0, 512, FAULT_LAST_CUT));
  host.submit(job(0, 512, 0, 1, 2, 0, 400));
  wait_done();
  host.submit(matcher_job(1, 512, FAULT_LAST_LABEL));
  host.submit(job(1, 1024, 0, 2, 2, 0, 600));
  wait_done();
  host.submit(job(2, 512, 0, 0, 2, 0, 400));
  wait_done();
  expect_drops();
endtask

// Packets that carry every LLR without TLAST (MR-7). A timeout is specified. A TUSER change or
// an empty TLAST beat has no stated status, so any input outcome is taken, and the next job
// must not be touched.
task test_match_packet_end();
  alf_job j;
  bring_up();
  host.set_timeout(300);
  host.submit(matcher_job(0, 512, FAULT_FULL_STOP));
  host.submit(job(0, 512, 0, 0, 2, 0, 400));
  wait_done();
  j = matcher_job(1, 512, FAULT_FULL_CUT);
  host.submit(j);
  host.submit(job(1, 512, 0, 1, 2, 0, 400));
  wait_done();
  alf_log::note($sformatf("every LLR without TLAST, then another TUSER: status %0d", j.seen_status
                ));
  j = matcher_job(2, 512, FAULT_FULL_EMPTY_LAST);
  host.submit(j);
  host.submit(job(2, 512, 0, 2, 2, 0, 400));
  wait_done();
  alf_log::note($sformatf(
                "every LLR without TLAST, then an empty TLAST beat: status %0d", j.seen_status));
endtask

// A late packet for a failed request whose ID has come round again, sent under the old
// EPOCH after software advanced it, is drained (MR-3)
task test_match_id_wrap();
  alf_job failed;
  alf_job again;
  alf_llr_src::inject_t stale;
  int old_epoch;
  int waited;
  bring_up();
  host.set_timeout(60);
  src.valid_pct = 100;
  failed = matcher_job(0, 128, FAULT_UNANSWERED);
  host.submit(failed);
  wait_done();

  // Take the ID counter round to the failed request's ID
  for (int i = 0; i < 255; i++) host.submit(job(i % 4, 128, 0, 2, 1, 0, 800));
  wait_done();
  old_epoch = host.epoch;
  host.set_epoch(old_epoch ^ 'h3C);

  // Hold the stream until the new request is out, then send the stale packet first
  src.hold = 1'b1;
  again = job(1, 128, 0, 2, 1, 0, 800);
  host.submit(again);
  waited = 0;
  while (again.req_cycle < 0 && waited < 5000) begin
    @(posedge ctl.clk);
    waited++;
  end
  alf_log::check(
      again.req_cycle >= 0 && again.req_id == failed.req_id, $sformatf(
      "request 256 after a failed one has its ID %0d (seen %0d)", failed.req_id, again.req_id));
  stale.id = failed.req_id;
  stale.check = check_word_of(old_epoch, failed.req_id);
  stale.llrs = failed.tx_len;
  src.inject_q.push_back(stale);
  src.hold = 1'b0;
  wait_done();
  expect_drops();
endtask

// The beat after beat K/64 of the bit stream fails its job with INPUT_LONG and touches no
// other block, also at the largest K, while the other input buffers hold blocks (MR-8)
task test_match_enc_long();
  bring_up();
  set_timeout_all(800);
  bits.valid_pct = 100;
  host.submit(enc_job(0, 8192));
  submit_enc_fault(0, FAULT_LONG, 1, 8192);
  host.submit(enc_job(0, 8192, 0, 2));
  submit_enc_fault(1, FAULT_LONG, 5, 8192, 1);
  host.submit(enc_job(1, 8192, 0, 3));
  submit_enc_fault(2, FAULT_LONG, 1, 1024);
  host.submit(enc_job(2, 1024, 0, 1));
  submit_enc_fault(3, FAULT_LONG, 1, 128, 2);
  host.submit(enc_job(3, 128));
  finish_enc();

  // Beat K/64 without TLAST is not yet an error, and the job then times out
  submit_enc_fault(0, FAULT_FULL_STOP, 0, 8192);
  host.submit(enc_job(0, 8192, 0, 1));
  finish_enc();
endtask

// Under one EPOCH, the whole late packet of a failed request is drained while the request that
// takes its ID 256 requests later is outstanding, on both streams, because the request number's
// high byte is part of the check word (MR-3)
task test_match_id_reuse();
  alf_job failed_llr;
  alf_job failed_bit;
  alf_job again_llr;
  alf_job again_bit;
  alf_llr_src::req_t llr_req;
  alf_bit_src::req_t bit_req;
  bit ok;
  bring_up();

  // Fail request 0 of each stream unanswered
  failed_llr = matcher_job(0, 128, FAULT_UNANSWERED);
  failed_bit = enc_job(1, 128);
  failed_bit.fault = FAULT_UNANSWERED;
  host.submit(failed_llr);
  host.submit(failed_bit);
  finish_enc();

  // Take both request numbers to 256 under the same EPOCH
  for (int i = 0; i < 255; i++) begin
    host.submit(matcher_job(0, 128, FAULT_NONE));
    host.submit(enc_job(1, 128));
  end
  finish_enc();

  // Hold the requests that take the failed IDs, then send the failed requests' packets first
  src.hold  = 1'b1;
  bits.hold = 1'b1;
  again_llr = matcher_job(0, 128, FAULT_NONE);
  again_bit = enc_job(1, 128);
  host.submit(again_llr);
  host.submit(again_bit);
  wait_request(again_llr, ok);
  wait_request(again_bit, ok);
  alf_log::check(failed_llr.req_id == 0 && again_llr.req_id == 0 && src.reqs.size() > 0 &&
                 src.reqs[0].check == check_word_of(host.epoch, 256), $sformatf(
                 "LLR request 256 has ID %0d of failed request %0d", again_llr.req_id,
                 failed_llr.req_id));
  alf_log::check(failed_bit.req_id == 0 && again_bit.req_id == 0 && bits.reqs.size() > 0 &&
                 bits.reqs[0].check == check_word_of(host.epoch, 256), $sformatf(
                 "bit request 256 has ID %0d of failed request %0d", again_bit.req_id,
                 failed_bit.req_id));
  llr_req.id = failed_llr.req_id;
  llr_req.check = check_word_of(host.epoch, 0);
  llr_req.tag = failed_llr.tag;
  bit_req.id = failed_bit.req_id;
  bit_req.check = check_word_of(host.epoch, 0);
  bit_req.tag = failed_bit.tag;
  alf_log::note($sformatf("late packets with check word 0x%04h ahead of requests with 0x%04h",
                          llr_req.check, check_word_of(host.epoch, 256)));
  src.inject_request(llr_req);
  bits.inject_request(bit_req);
  src.hold  = 1'b0;
  bits.hold = 1'b0;
  finish_enc();
  alf_log::check(again_llr.seen_status == again_llr.model_status, $sformatf(
                 "decode job on the reused ID completed with status %0d, model %0d",
                 again_llr.seen_status, again_llr.model_status));
  alf_log::check(again_bit.seen_status == ALF_ST_OK, $sformatf(
                 "encode job on the reused ID completed with status %0d", again_bit.seen_status));
  expect_all_drops();
endtask

task run_match_test(output bit found);
  found = 1'b1;
  case (test_name)
    "match_timer": test_match_timer();
    "match_last_cycle": test_match_last_cycle();
    "match_packet_end": test_match_packet_end();
    "match_id_wrap": test_match_id_wrap();
    "match_id_reuse": test_match_id_reuse();
    "match_enc_long": test_match_enc_long();
    default: found = 1'b0;
  endcase
endtask
