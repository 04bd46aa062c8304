// LLR stream source

class alf_llr_src;
  typedef struct {
    int id;
    int check;
    int q;
    int unsigned tag;
    longint unsigned cycle;
  } req_t;

  typedef struct {
    int id;
    int check;
    int llrs;
    alf_job job;
  } inject_t;

  stream_vif_t vif;
  alf_port_mon port_mon;
  alf_job plans[int unsigned];
  req_t reqs[$];
  req_t stale[$];
  inject_t inject_q[$];
  req_t current;
  bit busy;
  int req_log_queue[$];
  int unsigned req_log_tag[$];

  int req_ready_pct = 80;
  int valid_pct = 80;
  int epoch;
  int timeout_cycles = ALF_INPUT_TIMEOUT_RESET;
  int timeout_margin = 64;
  bit hold;
  int answered;
  int packets_drained;
  int requests_total;
  int requests_since_reset;

  // Beats of a packet already sent by the packet before it, by tag
  int resume_beats[int unsigned];

  // Request order and inputs not yet ended, for the latency rule
  longint req_offer = -1;
  alf_job last_req_job;

  // Ready cycles of the stream, and the count by which every earlier request has surely ended
  longint ready_count;
  longint prev_end_count;
  alf_job open_inputs[$];

  function new(stream_vif_t vif);
    this.vif = vif;
  endfunction

  function bit coin(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  task drive_idle();
    vif.llr_req_ready <= 1'b0;
    vif.llr_tvalid <= 1'b0;
    vif.llr_tdata <= '0;
    vif.llr_tkeep <= '0;
    vif.llr_tlast <= 1'b0;
    vif.llr_tuser <= '0;
    vif.bit_req_ready <= 1'b0;
    vif.bit_tvalid <= 1'b0;
    vif.bit_tdata <= '0;
    vif.bit_tlast <= 1'b0;
    vif.bit_tuser <= '0;
    vif.cod_tready <= 1'b0;
  endtask

  function void register(alf_job job);
    plans[job.tag] = job;
  endfunction

  // Packets meant for requests that a reset abandoned
  function void inject_stale();
    foreach (stale[i]) begin
      inject_t pkt;
      pkt.id = stale[i].id;
      pkt.check = stale[i].check;
      pkt.llrs = 64 + int'($urandom_range(200));
      inject_q.push_back(pkt);
    end
    stale.delete();
  endfunction

  // Queue the whole packet of an abandoned request, with the job's LLRs and the TUSER that the
  // request gave it
  function void inject_request(req_t req);
    inject_t pkt;
    pkt.id = req.id;
    pkt.check = req.check;
    pkt.job = plans.exists(req.tag) ? plans[req.tag] : null;
    pkt.llrs = pkt.job != null ? pkt.job.tx_len : 64;
    inject_q.push_back(pkt);
  endfunction

  function void inject_unknown(int id, int llrs);
    inject_t pkt;
    pkt.id = id;
    pkt.check = check_word_of(epoch, id);
    pkt.llrs = llrs;
    inject_q.push_back(pkt);
    alf_tb_cov::get().unknown_packet(0);
  endfunction

  // Request channel
  task req_loop();
    bit was_reset;
    was_reset = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (!was_reset) begin
          if (busy) stale.push_back(current);
          foreach (reqs[i]) stale.push_back(reqs[i]);
          reqs.delete();
          busy = 1'b0;
        end
        req_offer = -1;
        last_req_job = null;
        open_inputs.delete();
        prev_end_count = ready_count;
        requests_since_reset = 0;
        was_reset = 1'b1;
        vif.llr_req_ready <= 1'b0;
        continue;
      end
      was_reset = 1'b0;
      if (vif.llr_tready) ready_count++;
      if (vif.llr_req_valid && req_offer < 0) req_offer = longint'(now_cycle);
      if (vif.llr_req_valid && vif.llr_req_ready) begin
        accept(vif.llr_req_id, vif.llr_req_check, vif.llr_req_queue, vif.llr_req_tag);
        req_offer = -1;
      end
      vif.llr_req_ready <= coin(req_ready_pct);
    end
  endtask

  function void accept(int id, int check, int q, int unsigned tag);
    req_t req;
    req.id = id;
    req.check = check;
    req.q = q;
    req.tag = tag;
    req.cycle = now_cycle;
    requests_total++;
    req_log_queue.push_back(q);
    req_log_tag.push_back(tag);
    if (id != (requests_since_reset & 'hFF) || check != check_word_of(epoch, requests_since_reset))
      alf_log::fail($sformatf(
                    "request %0d carries ID %0d and check word 0x%04h, expected 0x%04h",
                    requests_since_reset,
                    id,
                    check,
                    check_word_of(
                        epoch, requests_since_reset
                    )
                    ));
    requests_since_reset++;
    foreach (reqs[i])
    if (reqs[i].id == id) alf_log::fail($sformatf("request ID %0d issued twice", id));
    if (busy && current.id == id) alf_log::fail($sformatf("request ID %0d issued twice", id));
    if (!plans.exists(tag)) alf_log::fail($sformatf("request for unknown tag 0x%08h", tag));
    else begin
      alf_job job = plans[tag];
      if (job.q != q)
        alf_log::fail($sformatf(
                      "request for tag 0x%08h names queue %0d, job is on queue %0d", tag, q, job.q
                      ));
      if (job.op != ALF_OP_DECODE)
        alf_log::fail($sformatf("LLR request for encode job tag 0x%08h", tag));
      if (job.req_cycle >= 0) alf_log::fail($sformatf("second request for tag 0x%08h", tag));
      if (job.check_status >= 0)
        alf_log::fail($sformatf("request for a job that should fail its checks: %s", job.describe()
                      ));
      job.req_cycle = longint'(now_cycle);
      job.req_id = id;
      job.req_offer_cycle = req_offer;
      job.timeout_at_req = timeout_cycles;
      job.prev_req = last_req_job;
      last_req_job = job;
      job.req_ready_count = ready_count;
      open_inputs.push_back(job);
    end
    reqs.push_back(req);
  endfunction

  // One beat; ok is 0 when a reset cut it off
  task send_beat(input bit [511:0] data, input bit [63:0] keep, input bit last,
                 input bit [STREAM_USER_W-1:0] user, output bit ok);
    ok = 1'b0;
    while (!coin(
        valid_pct
    )) begin
      vif.llr_tvalid <= 1'b0;
      @(posedge vif.clk);
      if (!vif.rst_n) return;
    end
    vif.llr_tvalid <= 1'b1;
    vif.llr_tdata  <= data;
    vif.llr_tkeep  <= keep;
    vif.llr_tlast  <= last;
    vif.llr_tuser  <= user;
    do begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.llr_tvalid <= 1'b0;
        return;
      end
    end while (!vif.llr_tready);
    vif.llr_tvalid <= 1'b0;
    ok = 1'b1;
  endtask

  // Send llrs values (the job's LLRs, then random ones), optionally without TLAST. The first
  // late_beats beats of a late packet restart the timer of the oldest request.
  task send_packet(input int id, input int check, input alf_job job, input int llrs,
                   input bit with_last, input int stall_beat, input int stall_cycles, output bit ok,
                   input bit own = 1'b1, input int first_beat = 0, input int late_beats = 0);
    int beats;
    bit [511:0] data;
    bit [63:0] keep;
    bit [STREAM_USER_W-1:0] user;
    int count;
    user = stream_user(id, check);
    beats = (llrs + 63) / 64;
    ok = 1'b1;
    for (int b = first_beat; b < beats; b++) begin
      count = (b == beats - 1) ? llrs - 64 * b : 64;
      data  = beat_data(job, b, count);
      if (b == beats - 1) keep = (count == 64) ? '1 : (64'(1) << count) - 64'(1);
      else keep = {$urandom, $urandom};
      if (b == stall_beat) begin
        repeat (stall_cycles) begin
          @(posedge vif.clk);
          if (!vif.rst_n) begin
            ok = 1'b0;
            return;
          end
        end
      end
      send_beat(data, keep, with_last && (b == beats - 1), user, ok);
      if (!ok) return;
      if (own && job != null) own_beat(job, count, with_last && (b == beats - 1));
      else foreign_beat();
      if (b < late_beats && port_mon != null) port_mon.late_beat(1'b0);
    end
  endtask

  // Wait a while for the request after the current one, without failing when none comes
  task wait_next_quietly(input int cycles, output bit ok);
    int waited = 0;
    ok = 1'b1;
    while (reqs.size() == 0 && waited < cycles) begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        ok = 1'b0;
        return;
      end
      waited++;
    end
  endtask

  // LLRs of one beat of the job's packet, random past its end
  function bit [511:0] beat_data(alf_job job, int beat, int count);
    bit [511:0] data;
    for (int i = 0; i < 64; i++) begin
      int index = 64 * beat + i;
      if (i < count && job != null && index < job.tx_len) data[8*i+:8] = job.tx[index];
      else data[8*i+:8] = 8'($urandom);
    end
    return data;
  endfunction

  // Offer a beat now and hold it until it is taken
  task put_beat(input bit [511:0] data, input bit [63:0] keep, input bit last,
                input bit [STREAM_USER_W-1:0] user, output bit ok);
    ok = 1'b0;
    vif.llr_tvalid <= 1'b1;
    vif.llr_tdata  <= data;
    vif.llr_tkeep  <= keep;
    vif.llr_tlast  <= last;
    vif.llr_tuser  <= user;
    do begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.llr_tvalid <= 1'b0;
        return;
      end
    end while (!vif.llr_tready);
    vif.llr_tvalid <= 1'b0;
    ok = 1'b1;
  endtask

  // Ready cycles so far, read after the falling edge, when every rising edge so far is
  // counted. The next beat is offered from here on.
  task settle(output longint count, output bit ok);
    vif.llr_tvalid <= 1'b0;
    @(negedge vif.clk);
    count = ready_count;
    ok = vif.rst_n;
  endtask

  // Wait for the cycle in which the stream is ready and exactly `elapsed` counted cycles have
  // passed since start_count, so that a beat offered now is taken in counted cycle elapsed + 1.
  // Call it right after settle, in the same half cycle.
  task wait_counted(input longint start_count, input int elapsed, output bit ok);
    ok = 1'b1;
    forever begin
      if (!vif.rst_n) begin
        ok = 1'b0;
        return;
      end
      if (ready_count - start_count > longint'(elapsed)) begin
        alf_log::fail($sformatf(
                      "stream source missed its cycle: %0d counted cycles passed, %0d planned",
                      ready_count - start_count,
                      elapsed
                      ));
        ok = 1'b0;
        return;
      end
      if (ready_count - start_count == longint'(elapsed) && vif.llr_tready) return;
      @(negedge vif.clk);
    end
  endtask

  // Wait until the block has issued the request after the current one
  task wait_next_request(output bit ok);
    int waited = 0;
    while (reqs.size() == 0 && waited < 2000 && vif.rst_n) begin
      @(posedge vif.clk);
      waited++;
    end
    ok = reqs.size() > 0;
    if (!ok) alf_log::fail("the request after a matcher case was not issued within 2,000 cycles");
  endtask

  // First beat of the next request's packet, taken in counted cycle elapsed + 1 after start
  task next_first_beat(input longint start_count, input int elapsed, output bit ok);
    req_t   next;
    alf_job other;
    next = reqs[0];
    if (!plans.exists(next.tag)) begin
      alf_log::fail($sformatf("request for unknown tag 0x%08h", next.tag));
      ok = 1'b0;
      return;
    end
    other = plans[next.tag];
    wait_counted(start_count, elapsed, ok);
    if (!ok) return;
    put_beat(beat_data(other, 0, 64), '1, other.tx_len <= 64, stream_user(next.id, next.check),
             ok);
    if (!ok) return;
    own_beat(other, other.tx_len < 64 ? other.tx_len : 64, other.tx_len <= 64);
    resume_beats[next.tag] = 1;
  endtask

  // Matcher cases of the design review, timed in counted cycles of the input timeout
  task answer_matcher(req_t req, alf_job job, longint start_count, output bit ok);
    int beats = (job.tx_len + 63) / 64;
    int half = beats / 2;
    bit [STREAM_USER_W-1:0] user = stream_user(req.id, req.check);
    longint count;
    ok = 1'b1;
    case (job.fault)

      // Every later beat in the gap's counted cycle, the gap running through 1 to the timeout
      // with the timeout in every other beat; a late beat comes one counted cycle past the
      // timeout and starts a drained packet
      FAULT_PACED, FAULT_PACED_LATE: begin
        for (int b = 0; b < beats; b++) begin
          int count_llrs = (b == beats - 1) ? job.tx_len - 64 * b : 64;
          bit last = b == beats - 1;
          bit late = job.fault == FAULT_PACED_LATE && b >= half;
          if (b > 0) begin
            int gap = (b % 2 == 1) ? timeout_cycles : 1 + (b / 2) % timeout_cycles;
            if (job.fault == FAULT_PACED_LATE && b == half) gap = timeout_cycles + 1;
            else if (late) gap = 1;
            settle(count, ok);
            if (ok && late && b > half) begin
              put_beat(beat_data(job, b, count_llrs), last ? (64'(1) << count_llrs) - 64'(1) : '1,
                       last, user, ok);
            end else begin
              if (ok) wait_counted(count, gap - 1, ok);
              if (ok)
                put_beat(beat_data(job, b, count_llrs),
                         (last && count_llrs < 64) ? (64'(1) << count_llrs) - 64'(1) : '1, last,
                         user, ok);
            end
          end else begin
            put_beat(beat_data(job, b, count_llrs),
                     (last && count_llrs < 64) ? (64'(1) << count_llrs) - 64'(1) : '1, last, user,
                     ok);
          end
          if (!ok) return;
          if (late) begin
            foreign_beat();
            if (port_mon != null) port_mon.late_beat(1'b0);
          end else own_beat(job, count_llrs, last);
        end
        if (job.fault == FAULT_PACED_LATE) packets_drained++;
      end

      // Half the packet, then in the last counted cycle a TLAST beat that ends it short
      FAULT_LAST_SHORT: begin
        send_packet(req.id, req.check, job, half * 64, 1'b0, -1, 0, ok);
        if (ok) settle(count, ok);
        if (ok) wait_counted(count, timeout_cycles - 1, ok);
        if (ok) put_beat(beat_data(job, half, 64), '1, 1'b1, user, ok);
        if (ok) own_beat(job, 64, 1'b1);
      end

      // Half the packet, then in the last counted cycle the next request's first beat
      FAULT_LAST_CUT: begin
        wait_next_request(ok);
        if (ok) send_packet(req.id, req.check, job, half * 64, 1'b0, -1, 0, ok);
        if (ok) settle(count, ok);
        if (ok) next_first_beat(count, timeout_cycles - 1, ok);
      end

      // No packet, and the next request's first beat in the last counted cycle of this one
      FAULT_LAST_LABEL: begin
        wait_next_request(ok);
        if (ok) settle(count, ok);
        if (ok) next_first_beat(start_count, timeout_cycles - 1, ok);
      end

      // Every LLR without TLAST, then no beat, another TUSER or an empty TLAST beat
      FAULT_FULL_STOP, FAULT_FULL_CUT, FAULT_FULL_EMPTY_LAST: begin
        if (job.fault == FAULT_FULL_CUT) wait_next_request(ok);
        if (ok) send_packet(req.id, req.check, job, beats * 64, 1'b0, -1, 0, ok);
        if (ok) settle(count, ok);
        case (job.fault)
          FAULT_FULL_STOP:
          if (ok) wait_timeout(count + longint'(timeout_cycles + timeout_margin), ok);
          FAULT_FULL_CUT: if (ok) next_first_beat(count, 0, ok);
          default: begin
            if (ok) put_beat(beat_data(job, beats, 0), '0, 1'b1, user, ok);
            if (ok) own_beat(job, 0, 1'b1);
          end
        endcase
      end
      default: ;
    endcase
  endtask

  // A beat of another TUSER cuts the packet under way of the oldest open input
  function void foreign_beat();
    if (open_inputs.size() > 0 && open_inputs[0].last_beat_cycle >= 0 &&
        open_inputs[0].label_cycle < 0)
      open_inputs[0].label_cycle = longint'(now_cycle);
  endfunction

  // Input end of the job as seen at the port. Its first beat also ends every earlier request.
  function void own_beat(alf_job job, int count, bit last);
    if (job.last_beat_cycle < 0)
      while (open_inputs.size() > 0 && open_inputs[0] != job) begin
        if (open_inputs[0].label_cycle < 0) open_inputs[0].label_cycle = longint'(now_cycle);
        void'(open_inputs.pop_front());
      end
    job.last_beat_cycle = longint'(now_cycle);
    job.llrs_accepted += count;
    if (job.end_beat_cycle < 0 && (last || job.llrs_accepted > job.tx_len)) begin
      job.end_beat_cycle = longint'(now_cycle);
      foreach (open_inputs[i])
        if (open_inputs[i] == job) begin
          open_inputs.delete(i);
          break;
        end
    end
  endfunction

  // Idle until the stream has been ready for the given count
  task wait_timeout(input longint target, output bit ok);
    ok = 1'b1;
    vif.llr_tvalid <= 1'b0;
    while (ready_count < target) begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        ok = 1'b0;
        return;
      end
    end
  endtask

  // The timer of a request runs once every earlier request has ended, so a job without a
  // packet times out one timeout after the later of its request and the end of the one before
  task answer(req_t req, alf_job job);
    bit ok;
    int llrs;
    int beats;
    longint start_count;
    longint end_count;
    start_count = job.req_ready_count >= 0 ? job.req_ready_count : ready_count;
    if (prev_end_count > start_count) start_count = prev_end_count;
    end_count = start_count + longint'(timeout_cycles);
    llrs = job.tx_len;
    beats = (llrs + 63) / 64;
    ok = 1'b1;
    case (job.fault)
      FAULT_NONE: begin
        int first = resume_beats.exists(req.tag) ? resume_beats[req.tag] : 0;
        send_packet(req.id, req.check, job, llrs, 1'b1, -1, 0, ok, 1'b1, first);
      end
      FAULT_DELAY: begin
        repeat (job.fault_amount) @(posedge vif.clk);
        send_packet(req.id, req.check, job, llrs, 1'b1, -1, 0, ok);
      end
      FAULT_STALL: send_packet(req.id, req.check, job, llrs, 1'b1, beats / 2, job.fault_amount, ok);
      FAULT_SKIP: ;
      FAULT_SHORT: begin
        int short_llrs = llrs - job.fault_amount;
        if (short_llrs < 1) short_llrs = 1;
        send_packet(req.id, req.check, job, short_llrs, 1'b1, -1, 0, ok);
      end
      FAULT_LONG: send_packet(req.id, req.check, job, llrs + job.fault_amount, 1'b1, -1, 0, ok);
      FAULT_MISLABEL: begin
        int wrong_id = req.id ^ 'h80;
        send_packet(wrong_id, check_word_of(epoch, wrong_id), job, llrs, 1'b1, -1, 0, ok, 1'b0);
        packets_drained++;
      end
      FAULT_BAD_CHECK: begin
        send_packet(req.id, req.check ^ 'h01, job, llrs, 1'b1, -1, 0, ok, 1'b0);
        packets_drained++;
      end
      FAULT_STOP: begin
        send_packet(req.id, req.check, job, (beats / 2 + 1) * 64, 1'b0, -1, 0, ok);
        end_count = ready_count + longint'(timeout_cycles);
        if (ok) wait_timeout(end_count + longint'(timeout_margin), ok);
      end
      FAULT_LATE: begin
        wait_timeout(end_count + longint'(timeout_margin), ok);
        job.input_end_cycle = longint'(now_cycle);
        if (ok) send_packet(req.id, req.check, job, llrs, 1'b1, -1, 0, ok, 1'b0, 0, beats);
        packets_drained++;
      end

      // Held past the timeout by fault_amount counted cycles, then sent whole as a late
      // packet once the next request is out
      FAULT_HELD: begin
        wait_timeout(start_count + longint'(job.fault_amount), ok);
        job.input_end_cycle = longint'(now_cycle);
        if (ok) wait_next_quietly(4000, ok);
        if (ok) send_packet(req.id, req.check, job, llrs, 1'b1, -1, 0, ok, 1'b0, 0, beats);
        packets_drained++;
      end

      // The next request's packet first, which fails this request with INPUT_LABEL, then this
      // packet as a late one
      FAULT_SWAP: begin
        wait_next_request(ok);
        if (ok) begin
          req_t next = reqs[0];
          alf_job other = plans.exists(next.tag) ? plans[next.tag] : null;
          int other_llrs = other != null ? other.tx_len : 64;
          send_packet(next.id, next.check, other, other_llrs, 1'b1, -1, 0, ok, other != null);
          resume_beats[next.tag] = (other_llrs + 63) / 64;
        end
        job.input_end_cycle = longint'(now_cycle);
        if (ok) send_packet(req.id, req.check, job, llrs, 1'b1, -1, 0, ok, 1'b0, 0, beats);
        packets_drained++;
      end
      FAULT_UNANSWERED: wait_timeout(end_count + longint'(timeout_margin), ok);
      FAULT_CUT: begin
        send_packet(req.id, req.check, job, (beats / 2) * 64, 1'b0, -1, 0, ok);
        end_count = ready_count + longint'(timeout_cycles);
      end
      default: answer_matcher(req, job, start_count, ok);
    endcase

    // A packet with TLAST ends its job, anything else may run to its timeout. The beats of a
    // late packet restart the timer of the next request, so it counts from the packet's end.
    case (job.fault)
      FAULT_NONE, FAULT_DELAY, FAULT_STALL, FAULT_SHORT, FAULT_LONG, FAULT_PACED, FAULT_LAST_SHORT,
          FAULT_LAST_CUT, FAULT_LAST_LABEL, FAULT_FULL_CUT, FAULT_FULL_EMPTY_LAST, FAULT_SWAP,
          FAULT_LATE, FAULT_HELD:
      prev_end_count = ready_count;
      FAULT_PACED_LATE, FAULT_FULL_STOP: prev_end_count = ready_count + longint'(timeout_cycles);
      default: prev_end_count = end_count;
    endcase
    if (job.input_end_cycle < 0 || !(job.fault inside {FAULT_LATE, FAULT_HELD, FAULT_SWAP}))
      job.input_end_cycle = longint'(now_cycle);
  endtask

  // Stream channel, answers in request order
  task stream_loop();
    forever begin
      bit ok;
      @(posedge vif.clk);
      vif.llr_tvalid <= 1'b0;
      if (!vif.rst_n) continue;
      if (inject_q.size() > 0) begin
        inject_t pkt = inject_q.pop_front();
        send_packet(pkt.id, pkt.check, pkt.job, pkt.llrs, 1'b1, -1, 0, ok, 1'b0);
        packets_drained++;
        continue;
      end
      if (hold || reqs.size() == 0) continue;
      current = reqs.pop_front();
      busy = 1'b1;
      if (plans.exists(current.tag)) begin
        alf_job job = plans[current.tag];
        answer(current, job);
        alf_log::note($sformatf(
                      "request ID %0d (tag 0x%08h, queue %0d) answered, %0d LLRs, %s",
                      current.id,
                      current.tag,
                      current.q,
                      job.tx_len,
                      job.fault.name()
                      ));
      end
      busy = 1'b0;
      answered++;
    end
  endtask

  // One beat on the bit stream, which must be accepted and dropped
  task send_bit_beat(output bit ok);
    int cycles;
    ok = 1'b0;
    vif.bit_tvalid <= 1'b1;
    vif.bit_tdata  <= {$urandom, $urandom};
    vif.bit_tlast  <= 1'b1;
    vif.bit_tuser  <= STREAM_USER_W'($urandom);
    cycles = 0;
    do begin
      @(posedge vif.clk);
      cycles++;
    end while (!vif.bit_tready && cycles < 100);
    ok = vif.bit_tready;
    vif.bit_tvalid <= 1'b0;
  endtask

  task run();
    drive_idle();
    fork
      req_loop();
      stream_loop();
    join_none
  endtask
endclass
