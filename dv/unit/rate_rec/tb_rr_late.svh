// Late-packet cases of the rate recovery testbench

  localparam int LATE_LIMIT = 24;

  int late_saved_gap;
  int late_saved_grp;
  int late_saved_req;
  int late_saved_rep;

  // Run the late-packet cases with a steady stream and no backpressure
  task automatic late_begin(string what);
    late_saved_gap = gap_percent;
    late_saved_grp = grp_stall_percent;
    late_saved_req = req_stall_percent;
    late_saved_rep = rep_stall_percent;
    gap_percent = 0;
    grp_stall_percent = 0;
    req_stall_percent = 0;
    rep_stall_percent = 0;
    input_timeout = 24'(LATE_LIMIT);
    repeat (4) @(posedge clk);
    $display("late packets: %s", what);
  endtask

  task automatic late_end();
    input_timeout = 24'(TIMEOUT_CYCLES);
    gap_percent = late_saved_gap;
    grp_stall_percent = late_saved_grp;
    req_stall_percent = late_saved_req;
    rep_stall_percent = late_saved_rep;
  endtask

  // Draw a job whose packet has at least a given number of beats
  function automatic tb_job late_job(kind_e kind, int min_beats, int max_k = 1024);
    tb_job t;
    do t = make_job(jobs.size(), kind, max_k, 2);
    while ((t.tx_len + LLR_PER_BEAT - 1) / LLR_PER_BEAT < min_beats);
    return t;
  endfunction

  function automatic int beats_of(tb_job t);
    return (t.tx_len + LLR_PER_BEAT - 1) / LLR_PER_BEAT;
  endfunction

  // Send a whole packet with a number of ready cycles without a beat ahead of each beat after the first
  task automatic send_slow(tb_job t, int gap, logic [REQ_USER_W-1:0] user);
    for (int b = 0; b < beats_of(t); b++) begin
      if (b > 0) wait_ready(gap);
      send_beat_of(t, b, user);
    end
  endtask

  // Send beats of a job's LLRs back to back, the last with TLAST
  task automatic send_beats(tb_job t, int beats, logic [REQ_USER_W-1:0] user);
    send_llrs(t, 0, LLR_PER_BEAT * beats, 1'b1, user);
  endtask

  // Stop the stream, wait a few cycles for a failure to be reported, and check that it was
  task automatic late_expect_failed(tb_job t, string what);
    stream_idle();
    for (int w = 0; w < 12 && !t.reported; w++) @(posedge clk);
    check(t.reported, what);
  endtask

  // Check that DROP_COUNT moved by the expected number of packets
  task automatic late_check_drops(string what, int drops_before, int expected);
    check(drops_seen - drops_before == expected, $sformatf(
          "%s: %0d drained packets counted, expected %0d", what, drops_seen - drops_before, expected));
  endtask

  // A timed-out or skipped request's packet arrives in full at a slow source, with the next
  // request's packet behind it; every gap stays below INPUT_TIMEOUT, so the next job is good
  task automatic late_slow(bit label);
    tb_job lost;
    tb_job jumped;
    tb_job next;
    int from;
    int drops_before;
    late_begin(label ? "INPUT_LABEL, then the skipped packet and the next one at a slow source" :
                   "INPUT_TIMEOUT, then the late packet and the next one at a slow source");
    drops_before = drops_seen;
    from = jobs.size();
    lost = late_job(label ? KIND_SKIP : KIND_SILENT, 3 * LATE_LIMIT / 2);
    add_job(lost);
    if (label) begin
      jumped = late_job(KIND_GOOD, 1, 512);
      add_job(jumped);
    end
    next = late_job(KIND_GOOD, 2, 1024);
    add_job(next);
    drops_expected++;
    fork
      drive_jobs(from);
      begin
        while (!next.id_known) @(posedge clk);
        if (label) send_llrs(jumped, 0, jumped.tx_len, 1'b1, user_of(jumped));
        else wait_ready(LATE_LIMIT + 2);
        stream_idle();
        while (!lost.reported) @(posedge clk);
        send_slow(lost, LATE_LIMIT - 2, user_of(lost));
        wait_ready(LATE_LIMIT - 2);
        send_slow(next, LATE_LIMIT - 2, user_of(next));
        stream_idle();
      end
    join
    drain("late packet at a slow source");
    late_check_drops("late packet at a slow source", drops_before, 1);
    late_end();
  endtask

  // Beats beyond the planned length count: with INPUT_TIMEOUT - 1 of them the next packet is in
  // time, with INPUT_TIMEOUT of them the next request fails on the last one
  task automatic late_longer();
    for (int fail = 0; fail < 2; fail++) begin
      tb_job lost;
      tb_job next;
      tb_job after;
      int from;
      int drops_before;
      int extra;
      late_begin($sformatf("late packet %0d beats longer than planned",
                           fail ? LATE_LIMIT : LATE_LIMIT - 1));
      drops_before = drops_seen;
      from = jobs.size();
      extra = fail ? LATE_LIMIT : LATE_LIMIT - 1;
      lost = late_job(KIND_SILENT, 2, 512);
      add_job(lost);
      next = late_job(fail ? KIND_SILENT : KIND_GOOD, 2, 512);
      add_job(next);
      after = late_job(KIND_GOOD, 1, 512);
      add_job(after);
      drops_expected += fail ? 2 : 1;
      fork
        drive_jobs(from);
        begin
          while (!after.id_known) @(posedge clk);
          wait_ready(LATE_LIMIT + 2);
          send_beats(lost, beats_of(lost) + extra, user_of(lost));
          send_llrs(next, 0, next.tx_len, 1'b1, user_of(next));
          send_llrs(after, 0, after.tx_len, 1'b1, user_of(after));
          stream_idle();
        end
      join
      drain("late packet longer than planned");
      late_check_drops("late packet longer than planned", drops_before, fail ? 2 : 1);
      late_end();
    end
  endtask

  // Five requests time out; the first one's entry is replaced, so its packet counts, while the
  // second one's packet is still excused
  task automatic late_evict();
    tb_job lost[5];
    tb_job next;
    tb_job after;
    int from;
    int drops_before;
    late_begin("a fifth failure replaces the oldest kept request");
    drops_before = drops_seen;
    from = jobs.size();
    foreach (lost[n]) begin
      lost[n] = late_job(KIND_SILENT, LATE_LIMIT + 4);
      add_job(lost[n]);
    end
    next = late_job(KIND_SILENT, 2, 512);
    add_job(next);
    after = late_job(KIND_GOOD, 2, 512);
    add_job(after);
    drops_expected += 3;
    fork
      drive_jobs(from);
      begin
        while (!after.id_known) @(posedge clk);
        while (!lost[4].reported) @(posedge clk);

        // The second one's late packet at a slow source keeps the next request alive
        send_slow(lost[1], LATE_LIMIT - 2, user_of(lost[1]));
        check(!next.reported, "the next request survives the kept packet");

        // The first one's packet is a plain drained packet, so the next request fails on it
        send_beats(lost[0], LATE_LIMIT + 2, user_of(lost[0]));
        late_expect_failed(next, "the next request fails on the replaced one's packet");

        // The next request's own packet is now late, and the job after it is good
        send_slow(next, LATE_LIMIT - 2, user_of(next));
        wait_ready(LATE_LIMIT - 2);
        send_slow(after, LATE_LIMIT - 2, user_of(after));
        stream_idle();
      end
    join
    drain("fifth failure");
    late_check_drops("fifth failure", drops_before, 3);
    late_end();
  endtask

  // Only the first packet with a kept ID and check word is excused
  task automatic late_twice();
    tb_job lost;
    tb_job next;
    tb_job after;
    int from;
    int drops_before;
    late_begin("two packets with one kept ID");
    drops_before = drops_seen;
    from = jobs.size();
    lost = late_job(KIND_SILENT, LATE_LIMIT + 4);
    add_job(lost);
    next = late_job(KIND_SILENT, 2, 512);
    add_job(next);
    after = late_job(KIND_GOOD, 2, 512);
    add_job(after);
    drops_expected += 3;
    fork
      drive_jobs(from);
      begin
        while (!after.id_known) @(posedge clk);
        wait_ready(LATE_LIMIT + 2);
        send_slow(lost, LATE_LIMIT - 2, user_of(lost));
        check(!next.reported, "the next request survives the first late packet");
        send_beats(lost, LATE_LIMIT + 2, user_of(lost));
        late_expect_failed(next, "the next request fails on the second packet of the same ID");
        send_llrs(next, 0, next.tx_len, 1'b1, user_of(next));
        send_llrs(after, 0, after.tx_len, 1'b1, user_of(after));
        stream_idle();
      end
    join
    drain("two packets with one kept ID");
    late_check_drops("two packets with one kept ID", drops_before, 3);
    late_end();
  endtask

  // Two kept requests whose late packets follow one another are both excused
  task automatic late_two_kept();
    tb_job lost[2];
    tb_job after;
    int from;
    int drops_before;
    late_begin("two kept requests, then both late packets in turn");
    drops_before = drops_seen;
    from = jobs.size();
    foreach (lost[n]) begin
      lost[n] = late_job(KIND_SILENT, LATE_LIMIT + 4);
      add_job(lost[n]);
    end
    after = late_job(KIND_GOOD, 2, 512);
    add_job(after);
    drops_expected += 2;
    fork
      drive_jobs(from);
      begin
        while (!after.id_known) @(posedge clk);
        while (!lost[1].reported) @(posedge clk);
        send_slow(lost[0], LATE_LIMIT - 2, user_of(lost[0]));
        wait_ready(LATE_LIMIT - 2);
        send_slow(lost[1], LATE_LIMIT - 2, user_of(lost[1]));
        check(!after.reported, "the next request survives both late packets");
        wait_ready(LATE_LIMIT - 2);
        send_slow(after, LATE_LIMIT - 2, user_of(after));
        stream_idle();
      end
    join
    drain("two kept requests");
    late_check_drops("two kept requests", drops_before, 2);
    late_end();
  endtask

  // Reset empties the table: a kept request's packet after reset counts like any drained packet
  task automatic late_reset();
    tb_job lost;
    tb_job next;
    tb_job after;
    logic [REQ_USER_W-1:0] lost_user;
    int from;
    late_begin("reset with a kept request");
    from = jobs.size();
    lost = late_job(KIND_SILENT, LATE_LIMIT + 4);
    add_job(lost);
    fork
      drive_jobs(from);
    join
    while (!lost.reported) @(posedge clk);
    lost_user = user_of(lost);
    repeat (4) @(posedge clk);

    // Reset with the entry kept
    monitors_on = 1'b0;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    jobs.delete();
    owners.delete();
    failures.delete();
    session_base = req_count;
    rst_n <= 1'b1;
    @(posedge clk);
    monitors_on = 1'b1;
    epoch = epoch + 8'h11;

    next = late_job(KIND_SILENT, 2, 512);
    add_job(next);
    after = late_job(KIND_GOOD, 2, 512);
    add_job(after);
    drops_expected++;
    fork
      drive_jobs(0);
      begin
        while (!next.id_known) @(posedge clk);
        send_beats(lost, LATE_LIMIT + 2, lost_user);
        late_expect_failed(next, "the next request fails on the packet kept before reset");
        while (!after.id_known) @(posedge clk);
        check(lost_user != user_of(next) && lost_user != user_of(after),
              "the kept request's TUSER is not in use after reset");
        send_llrs(after, 0, after.tx_len, 1'b1, user_of(after));
        stream_idle();
      end
    join
    drain("reset with a kept request");
    late_end();
  endtask

  // The late packet's first beat comes in the cycle of the next request's handshake, so it is
  // matched without that request, and its later beats restart the new request's count
  task automatic late_at_handshake();
    tb_job lost;
    tb_job next;
    int from;
    int drops_before;
    bit met;
    late_begin("late packet starting in the cycle of the next request's handshake");
    drops_before = drops_seen;
    from = jobs.size();
    lost = late_job(KIND_SILENT, 3 * LATE_LIMIT / 2);
    add_job(lost);
    drive_jobs(from);
    while (!lost.id_known) @(posedge clk);

    // Hold the request channel while the next job is taken and the lost one times out
    req_stall_percent = 100;
    next = late_job(KIND_GOOD, 2, 1024);
    add_job(next);
    drops_expected++;
    drive_jobs(from + 1);
    wait_ready(LATE_LIMIT + 2);
    while (!lost.reported) @(posedge clk);
    check(req_valid && !next.id_known, "the next request waits at the request channel");

    // Release the channel between edges, so that the request monitor raises TREADY for the same
    // edge at which the first beat is offered
    @(negedge clk);
    req_stall_percent = 0;
    @(posedge clk);
    s_tvalid <= 1'b1;
    s_tdata  <= {16{$urandom}};
    s_tkeep  <= '1;
    s_tlast  <= 1'b0;
    s_tuser  <= user_of(lost);
    @(posedge clk);
    met = s_tready && req_valid && req_ready;
    while (!s_tready) @(posedge clk);
    check(met, "the first late beat is taken in the cycle of the request's handshake");
    for (int b = 1; b < beats_of(lost); b++) begin
      wait_ready(LATE_LIMIT - 2);
      send_beat_of(lost, b, user_of(lost));
    end
    wait_ready(LATE_LIMIT - 2);
    send_slow(next, LATE_LIMIT - 2, user_of(next));
    stream_idle();
    drain("late packet at the handshake");
    late_check_drops("late packet at the handshake", drops_before, 1);
    late_end();
  endtask

  task automatic run_late_packets();
    late_slow(1'b0);
    late_slow(1'b1);
    late_longer();
    late_evict();
    late_twice();
    late_two_kept();
    late_at_handshake();
    late_reset();
  endtask
