// Bit stream source

class alf_bit_src;
  typedef struct {
    int id;
    int check;
    int q;
    int unsigned tag;
  } req_t;

  typedef struct {
    int id;
    int check;
    int beats;
    chandle model;
  } inject_t;

  stream_vif_t vif;
  alf_port_mon port_mon;
  alf_job plans[int unsigned];
  chandle models[int unsigned];
  req_t reqs[$];
  req_t stale[$];
  inject_t inject_q[$];
  req_t current;
  bit busy;

  int req_ready_pct = 80;
  int valid_pct = 80;
  int epoch;
  int timeout_cycles = ALF_INPUT_TIMEOUT_RESET;
  int timeout_margin = 64;
  bit hold;

  // Start a waiting packet in the cycle after the previous one ends
  bit back_to_back;
  int packets_drained;
  int requests_total;
  int requests_since_reset;
  int beats_sent;
  int unsigned req_order[$];

  // Request order and inputs not yet ended, for the latency rule
  alf_job last_req_job;
  alf_job open_inputs[$];

  function new(stream_vif_t vif);
    this.vif = vif;
  endfunction

  function bit coin(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function void register(alf_job job, chandle model);
    plans[job.tag]  = job;
    models[job.tag] = model;
  endfunction

  function void inject_unknown(int id, int beats);
    inject_t pkt;
    pkt.id = id;
    pkt.check = check_word_of(epoch, id);
    pkt.beats = beats;
    inject_q.push_back(pkt);
    alf_tb_cov::get().unknown_packet(1);
  endfunction

  // Queue the whole packet of an abandoned request, with the job's bits and the TUSER that the
  // request gave it
  function void inject_request(req_t req);
    inject_t pkt;
    pkt.id = req.id;
    pkt.check = req.check;
    pkt.beats = plans.exists(req.tag) ? plans[req.tag].k / 64 : 1;
    pkt.model = null;
    if (models.exists(req.tag)) pkt.model = models[req.tag];
    inject_q.push_back(pkt);
  endfunction

  // Forget every request after a reset of the block
  function void abandon();
    reqs.delete();
    inject_q.delete();
    req_order.delete();
    open_inputs.delete();
    last_req_job = null;
  endfunction

  // Request channel. The source is not reset with the block, so it keeps the requests that a
  // reset abandons.
  task req_loop();
    bit was_reset;
    was_reset = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (!was_reset) begin
          if (busy) stale.push_back(current);
          foreach (reqs[i]) stale.push_back(reqs[i]);
        end
        reqs.delete();
        busy = 1'b0;
        requests_since_reset = 0;
        was_reset = 1'b1;
        vif.bit_req_ready <= 1'b0;
        continue;
      end
      was_reset = 1'b0;
      if (vif.bit_req_valid && vif.bit_req_ready)
        accept(vif.bit_req_id, vif.bit_req_check, vif.bit_req_queue, vif.bit_req_tag);
      vif.bit_req_ready <= coin(req_ready_pct);
    end
  endtask

  function void accept(int id, int check, int q, int unsigned tag);
    req_t req;
    req.id = id;
    req.check = check;
    req.q = q;
    req.tag = tag;
    requests_total++;
    req_order.push_back(tag);
    if (id != (requests_since_reset & 'hFF) || check != check_word_of(epoch, requests_since_reset))
      alf_log::fail($sformatf(
                    "bit request %0d carries ID %0d and check word 0x%04h, expected 0x%04h",
                    requests_since_reset,
                    id,
                    check,
                    check_word_of(
                        epoch, requests_since_reset
                    )
                    ));
    requests_since_reset++;
    foreach (reqs[i])
    if (reqs[i].id == id) alf_log::fail($sformatf("bit request ID %0d issued twice", id));
    if (!plans.exists(tag)) alf_log::fail($sformatf("bit request for unknown tag 0x%08h", tag));
    else begin
      alf_job job = plans[tag];
      if (job.op != ALF_OP_ENCODE)
        alf_log::fail($sformatf("bit request for decode job tag 0x%08h", tag));
      if (job.q != q)
        alf_log::fail($sformatf(
                      "bit request for tag 0x%08h names queue %0d, job is on queue %0d",
                      tag,
                      q,
                      job.q
                      ));
      if (job.req_cycle >= 0) alf_log::fail($sformatf("second bit request for tag 0x%08h", tag));
      if (job.check_status >= 0)
        alf_log::fail($sformatf("bit request for a job that must not request: %s", job.describe()
                      ));
      job.req_cycle = longint'(now_cycle);
      job.req_id = id;
      job.timeout_at_req = timeout_cycles;
      job.prev_req = last_req_job;
      last_req_job = job;
      open_inputs.push_back(job);
    end
    reqs.push_back(req);
  endfunction

  // One beat; ok is 0 when a reset cut it off
  task send_beat(input bit [63:0] data, input bit last, input bit [STREAM_USER_W-1:0] user,
                 output bit ok);
    ok = 1'b0;
    while (!coin(
        valid_pct
    )) begin
      vif.bit_tvalid <= 1'b0;
      @(posedge vif.clk);
      if (!vif.rst_n) return;
    end
    vif.bit_tvalid <= 1'b1;
    vif.bit_tdata  <= data;
    vif.bit_tlast  <= last;
    vif.bit_tuser  <= user;
    do begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.bit_tvalid <= 1'b0;
        return;
      end
    end while (!vif.bit_tready);
    vif.bit_tvalid <= 1'b0;
    beats_sent++;
    ok = 1'b1;
  endtask

  // Beats of the job's bits (zero past the block), stalled before stall_beat. The first
  // late_beats beats of a late packet restart the timer of the oldest request.
  task send_packet(input int id, input int check, input chandle model, input int beats,
                   input bit with_last, input int stall_beat, input int stall_cycles,
                   output bit ok, input alf_job owner = null, input int late_beats = 0);
    bit [STREAM_USER_W-1:0] user;
    bit [63:0] data;
    user = stream_user(id, check);
    ok   = 1'b1;
    for (int b = 0; b < beats; b++) begin
      if (model != null) data = 64'(alf_dpi_enc_in_word(model, b));
      else data = {$urandom, $urandom};
      if (b == stall_beat) begin
        vif.bit_tvalid <= 1'b0;
        repeat (stall_cycles) begin
          @(posedge vif.clk);
          if (!vif.rst_n) begin
            ok = 1'b0;
            return;
          end
        end
      end
      send_beat(data, with_last && (b == beats - 1), user, ok);
      if (!ok) return;
      if (owner != null) own_beat(owner, with_last && (b == beats - 1));
      else foreign_beat();
      if (b < late_beats && port_mon != null) port_mon.late_beat(1'b1);
    end
  endtask

  // A beat of another TUSER cuts the packet under way of the oldest open input
  function void foreign_beat();
    if (open_inputs.size() > 0 && open_inputs[0].last_beat_cycle >= 0 &&
        open_inputs[0].label_cycle < 0)
      open_inputs[0].label_cycle = longint'(now_cycle);
  endfunction

  // Input end of the job as seen at the port. Its first beat also ends every earlier request.
  function void own_beat(alf_job job, bit last);
    if (job.last_beat_cycle < 0)
      while (open_inputs.size() > 0 && open_inputs[0] != job) begin
        if (open_inputs[0].label_cycle < 0) open_inputs[0].label_cycle = longint'(now_cycle);
        void'(open_inputs.pop_front());
      end
    job.last_beat_cycle = longint'(now_cycle);
    job.llrs_accepted++;
    if (job.end_beat_cycle < 0 && (last || job.llrs_accepted > job.k / 64)) begin
      job.end_beat_cycle = longint'(now_cycle);
      foreach (open_inputs[i])
        if (open_inputs[i] == job) begin
          open_inputs.delete(i);
          break;
        end
    end
  endfunction

  // Idle until the request has certainly timed out
  task wait_timeout(output bit ok);
    wait_ready(timeout_cycles + timeout_margin, ok);
  endtask

  // Idle until the stream has been ready for the given number of cycles
  task wait_ready(input int cycles, output bit ok);
    int ready_cycles;
    ready_cycles = 0;
    ok = 1'b1;
    vif.bit_tvalid <= 1'b0;
    while (ready_cycles < cycles) begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        ok = 1'b0;
        return;
      end
      if (vif.bit_tready) ready_cycles++;
    end
  endtask

  task answer(req_t req, alf_job job, chandle model);
    bit ok;
    int beats;
    beats = job.k / 64;
    ok = 1'b1;
    case (job.fault)
      FAULT_NONE: send_packet(req.id, req.check, model, beats, 1'b1, -1, 0, ok, job);
      FAULT_DELAY: begin
        repeat (job.fault_amount) @(posedge vif.clk);
        send_packet(req.id, req.check, model, beats, 1'b1, -1, 0, ok, job);
      end
      FAULT_STALL:
      send_packet(req.id, req.check, model, beats, 1'b1, beats / 2, job.fault_amount, ok, job);
      FAULT_SKIP: ;
      FAULT_SHORT: begin
        int short_beats = beats - job.fault_amount;
        if (short_beats < 1) short_beats = 1;
        send_packet(req.id, req.check, model, short_beats, 1'b1, -1, 0, ok, job);
      end
      FAULT_LONG: send_packet(req.id, req.check, model, beats + job.fault_amount, 1'b1, -1, 0, ok, job);
      FAULT_MISLABEL: begin
        int wrong_id = req.id ^ 'h80;
        send_packet(wrong_id, check_word_of(epoch, wrong_id), model, beats, 1'b1, -1, 0, ok);
        packets_drained++;
      end
      FAULT_BAD_CHECK: begin
        send_packet(req.id, req.check ^ 'h01, model, beats, 1'b1, -1, 0, ok);
        packets_drained++;
      end
      FAULT_STOP: begin
        send_packet(req.id, req.check, model, beats / 2, 1'b0, -1, 0, ok, job);
        if (ok) wait_timeout(ok);
      end
      FAULT_UNANSWERED: wait_timeout(ok);

      // Held past the timeout, then sent whole as a late packet once the next request is out
      FAULT_HELD: begin
        int waited = 0;
        wait_ready(job.fault_amount, ok);
        while (ok && reqs.size() == 0 && waited < 4000) begin
          @(posedge vif.clk);
          ok = vif.rst_n;
          waited++;
        end
        if (ok) send_packet(req.id, req.check, model, beats, 1'b1, -1, 0, ok, null, beats);
        packets_drained++;
      end

      // Every beat of the block without TLAST, then none
      FAULT_FULL_STOP: begin
        send_packet(req.id, req.check, model, beats, 1'b0, -1, 0, ok, job);
        if (ok) wait_timeout(ok);
      end

      // Half the block, then a beat of another ID ends the packet and starts a drained one
      FAULT_CUT: begin
        int other_id = req.id ^ 'h40;
        send_packet(req.id, req.check, model, beats / 2, 1'b0, -1, 0, ok, job);
        if (ok) send_packet(other_id, check_word_of(epoch, other_id), null, 1, 1'b1, -1, 0, ok);
        packets_drained++;
      end
      default: ;
    endcase
    job.input_end_cycle = longint'(now_cycle);
  endtask

  // Stream channel, answers in request order
  task stream_loop();
    bit chain = 1'b0;
    forever begin
      bit ok;
      if (!(chain && back_to_back && !hold && reqs.size() > 0)) @(posedge vif.clk);
      chain = 1'b0;
      if (!vif.rst_n) continue;
      if (inject_q.size() > 0) begin
        inject_t pkt = inject_q.pop_front();
        send_packet(pkt.id, pkt.check, pkt.model, pkt.beats, 1'b1, -1, 0, ok);
        packets_drained++;
        continue;
      end
      if (hold || reqs.size() == 0) continue;
      begin
        req_t req = reqs.pop_front();
        current = req;
        busy = 1'b1;
        if (plans.exists(req.tag)) begin
          alf_job job = plans[req.tag];
          answer(req, job, models[req.tag]);
          chain = 1'b1;
          alf_log::note($sformatf(
                        "bit request ID %0d (tag 0x%08h, queue %0d) answered, K %0d, %s",
                        req.id,
                        req.tag,
                        req.q,
                        job.k,
                        job.fault.name()
                        ));
        end
        busy = 1'b0;
      end
    end
  endtask

  task run();
    vif.bit_req_ready <= 1'b0;
    vif.bit_tvalid <= 1'b0;
    vif.bit_tdata <= '0;
    vif.bit_tlast <= 1'b0;
    vif.bit_tuser <= '0;
    fork
      req_loop();
      stream_loop();
    join_none
  endtask
endclass
