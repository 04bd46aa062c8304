// Completion and memory scoreboard

class alf_scoreboard extends alf_mem_monitor;
  alf_axi_mem mem;
  int lanes;
  int engines;
  alf_job expected[ALF_NUM_QUEUES][$];
  alf_job retired[ALF_NUM_QUEUES][$];

  // Ring geometry, from the host
  longint unsigned dq_base[ALF_NUM_QUEUES];
  longint unsigned cq_base[ALF_NUM_QUEUES];
  int dq_entries[ALF_NUM_QUEUES];
  int cq_entries[ALF_NUM_QUEUES];
  int cq_write_slot[ALF_NUM_QUEUES];
  int cq_records_written[ALF_NUM_QUEUES];
  int cq_records_consumed[ALF_NUM_QUEUES];
  bit cq_error_slot[ALF_NUM_QUEUES][int];

  // Expected queue counters
  int unsigned blocks[ALF_NUM_QUEUES];
  int unsigned crc_fails[ALF_NUM_QUEUES];
  int unsigned clipped[ALF_NUM_QUEUES];
  int unsigned errors[ALF_NUM_QUEUES];
  int unsigned last_error[ALF_NUM_QUEUES];
  int unsigned irq_seen;

  int completions;
  longint last_dispatch[ALF_NUM_QUEUES];
  int status_count[16];
  longint done_cycles[$];
  int latency_slack_min = 1 << 30;

  function new(alf_axi_mem mem, int lanes, int engines);
    this.mem = mem;
    this.lanes = lanes;
    this.engines = engines;
    mem.monitor = this;
  endfunction

  function int pending();
    int count = 0;
    foreach (expected[q]) count += expected[q].size();
    return count;
  endfunction

  function void add(alf_job job);
    expected[job.q].push_back(job);
  endfunction

  // Forget every job after a reset of the block
  function void abandon_all();
    foreach (expected[q]) begin
      expected[q].delete();
      retired[q].delete();
      cq_write_slot[q] = 0;
      cq_records_written[q] = 0;
      cq_records_consumed[q] = 0;
      cq_error_slot[q].delete();
      last_dispatch[q] = 0;
      blocks[q] = 0;
      crc_fails[q] = 0;
      clipped[q] = 0;
      errors[q] = 0;
      last_error[q] = 0;
    end
  endfunction

  function void clear_counters(int q);
    blocks[q] = 0;
    crc_fails[q] = 0;
    clipped[q] = 0;
    errors[q] = 0;
    last_error[q] = 0;
  endfunction

  function bit in_region(longint unsigned addr, longint unsigned base, longint unsigned bytes);
    return addr >= base && addr < base + bytes;
  endfunction

  // Every write of the block lands in an in-flight output buffer or a completion slot
  virtual function void on_write(longint unsigned addr, bit [511:0] data, bit [63:0] strb, int id);
    if (strb == '0) return;
    foreach (cq_base[q]) begin
      if (cq_entries[q] > 0 && in_region(addr, cq_base[q], 64 * cq_entries[q])) begin
        int slot = int'((addr - cq_base[q]) / 64);
        if (id != ALF_AXI_ID_CPL)
          alf_log::fail($sformatf("completion slot written with ID %0d", id));
        if (slot != cq_write_slot[q])
          alf_log::fail($sformatf(
                        "queue %0d completion written to slot %0d, expected slot %0d",
                        q,
                        slot,
                        cq_write_slot[q]
                        ));
        if (cq_records_written[q] - cq_records_consumed[q] >= cq_entries[q] - 1)
          alf_log::fail($sformatf(
                        "queue %0d completion slot %0d overwritten before it was consumed", q, slot
                        ));
        cq_write_slot[q] = (slot + 1) % cq_entries[q];
        cq_records_written[q]++;
        return;
      end
    end
    foreach (expected[q]) begin
      foreach (expected[q][i]) begin
        alf_job job = expected[q][i];
        if (job.buf_bytes > 0 && addr + 64 > job.out_addr && addr < job.out_addr + 64'(job.buf_bytes)) begin
          if (id < 2 || id >= 2 + engines)
            alf_log::fail($sformatf("output of tag 0x%08h written with ID %0d", job.tag, id));
          for (int b = 0; b < 64; b++) begin
            longint offset;
            if (!strb[b]) continue;
            offset = longint'(addr + 64'(b) - job.out_addr);
            if (offset < 0 || offset >= job.buf_bytes) begin
              alf_log::fail($sformatf(
                            "byte 0x%0h written outside the output buffer of tag 0x%08h",
                            addr + 64'(b),
                            job.tag
                            ));
            end else if (!job.written[offset]) begin
              job.written[offset] = 1'b1;
              job.written_count++;
            end
          end
          return;
        end
      end
    end
    alf_log::fail($sformatf(
                  "write by ID %0d to 0x%0h outside every buffer the block may write", id, addr));
  endfunction

  virtual function void on_read(longint unsigned addr, int id);
    foreach (dq_base[q]) begin
      if (dq_entries[q] > 0 && in_region(addr, dq_base[q], 64 * dq_entries[q])) begin
        int slot = int'((addr - dq_base[q]) / 64);
        foreach (expected[q][i]) begin
          if (expected[q][i].slot == slot && expected[q][i].fetch_cycle < 0) begin
            expected[q][i].fetch_cycle = longint'(now_cycle);
            return;
          end
        end
        alf_log::fail($sformatf(
                      "queue %0d descriptor slot %0d read without a new descriptor", q, slot));
        return;
      end
    end
    alf_log::fail($sformatf("read of 0x%0h outside the descriptor rings", addr));
  endfunction

  // Reference time and bound for the completion latency rule. Dispatch is not visible at
  // the ports, so a job that fails before input is timed from the later of its descriptor
  // read and the dispatch of the job ahead of it in its queue.
  function longint deadline(alf_job job);
    longint start;
    int bound;
    start = job.input_end_cycle;
    if (start < 0) begin
      start = job.fetch_cycle < 0 ? job.submit_cycle : job.fetch_cycle;
      if (last_dispatch[job.q] > start) start = last_dispatch[job.q];
    end
    if (job.req_cycle >= 0 && job.req_cycle > last_dispatch[job.q])
      last_dispatch[job.q] = job.req_cycle;
    else if (job.req_cycle < 0 && start > last_dispatch[job.q]) last_dispatch[job.q] = start;
    bound = job.check_status < 0 ? job.bound : 0;
    foreach (retired[job.q][i]) begin
      alf_job earlier = retired[job.q][i];
      if (earlier != job && earlier.done_cycle > start && earlier.check_status < 0 &&
          earlier.bound > bound)
        bound = earlier.bound;
    end
    return start + 4000 + bound;
  endfunction

  // Check one completion record, read from its slot when CQ_PROD moved
  function void check_completion(int q, int slot, bit [511:0] record);
    alf_job job;
    string problems;
    int status;
    int iterations;
    int queue_field;
    int desc_index;
    int clip;
    int nonzero;
    int k;
    bit decoded;
    longint limit;

    completions++;
    cq_records_consumed[q]++;
    if (expected[q].size() == 0) begin
      alf_log::fail(
          $sformatf(
          "queue %0d slot %0d: completion without a descriptor (tag 0x%08h)", q, slot, record[31:0]
          ));
      return;
    end
    job = expected[q].pop_front();
    job.done_cycle = longint'(now_cycle);
    retired[q].push_back(job);
    if (retired[q].size() > 64) void'(retired[q].pop_front());

    if (cq_error_slot[q].exists(slot)) begin
      errors[q]++;
      last_error[q] = ALF_ST_BUS_ERROR;
      alf_log::pass($sformatf("q%0d slot %0d: record write failed as injected", q, slot));
      return;
    end

    status = int'(record[39:32]);
    iterations = int'(record[44:40]);
    queue_field = int'(record[47:46]);
    desc_index = int'(record[63:48]);
    clip = int'(record[79:64]);
    nonzero = int'(record[95:80]);
    k = int'(record[111:96]);
    decoded = decoded_status(status);
    job.seen_status = status;
    if (status < 16) status_count[status]++;
    problems = "";

    if (status > 15 || !job.allowed[status])
      problems = {
        problems, $sformatf(" status %0d not allowed (mask 0x%04h);", status, job.allowed)
      };
    if (decoded && status != job.model_status)
      problems = {problems, $sformatf(" status %0d, model %0d;", status, job.model_status)};
    if (record[31:0] != (job.read_error ? 32'd0 : 32'(job.tag)))
      problems = {problems, $sformatf(" TAG 0x%08h;", record[31:0])};
    if (k != (job.read_error ? 0 : (job.k & 'hFFFF)))
      problems = {problems, $sformatf(" K %0d;", k)};
    if (queue_field != q) problems = {problems, $sformatf(" QUEUE %0d;", queue_field)};
    if (desc_index != job.slot) problems = {problems, $sformatf(" DESC_INDEX %0d;", desc_index)};
    if (record[45] || record[127:112] != '0 || record[511:128] != '0)
      problems = {problems, " reserved bits set;"};
    if (decoded) begin
      if (iterations != job.iterations)
        problems = {problems, $sformatf(" ITERATIONS %0d, model %0d;", iterations, job.iterations)};
      if (clip != job.clip_count)
        problems = {problems, $sformatf(" CLIP_COUNT %0d, model %0d;", clip, job.clip_count)};
      if (nonzero != job.nonzero_count)
        problems = {
          problems, $sformatf(" NONZERO_COUNT %0d, model %0d;", nonzero, job.nonzero_count)
        };
      if (job.op == ALF_OP_DECODE) problems = {problems, check_output(job, record)};
    end else begin
      if (iterations != 0 || clip != 0 || nonzero != 0)
        problems = {problems, " ITERATIONS or counts nonzero on a failed job;"};
      if (!(status == ALF_ST_BUS_ERROR && job.out_error) && job.written_count != 0)
        problems = {
          problems, $sformatf(" %0d output bytes written by a failed job;", job.written_count)
        };
    end

    limit = deadline(job);
    if (longint'(now_cycle) > limit)
      problems = {
        problems,
        $sformatf(
            " status %0d %0d cycles after the latency bound (fetch %0d request %0d input end %0d);",
            status,
            longint'(now_cycle) - limit,
            job.fetch_cycle,
            job.req_cycle,
            job.input_end_cycle
        )
      };
    else if (int'(limit - longint'(now_cycle)) < latency_slack_min)
      latency_slack_min = int'(limit - longint'(now_cycle));

    // Tally the queue counters
    if (decoded) begin
      blocks[q]++;
      clipped[q] += clip;
      if (status == ALF_ST_CRC_FAIL) crc_fails[q]++;
    end else if (status >= ALF_ST_DESC_INVALID) begin
      errors[q]++;
      last_error[q] = status;
    end
    done_cycles.push_back(longint'(now_cycle));

    if (problems == "")
      alf_log::pass(
          $sformatf(
          "q%0d slot %0d tag 0x%08h status %0d iter %0d", q, slot, job.tag, status, iterations));
    else alf_log::fail({job.describe(), ":", problems});
  endfunction

  // Header and hard decisions in the output buffer
  function string check_output(alf_job job, bit [511:0] record);
    bit [511:0] header;
    int bad_bytes;
    int first_bad;
    header = mem.read_line(job.out_addr);
    if (job.written_count != job.buf_bytes)
      return $sformatf(" %0d of %0d output bytes written;", job.written_count, job.buf_bytes);
    if (header[127:0] != record[127:0]) return " output header differs from the completion;";
    if (header[511:128] != '0) return " output header bytes 0x10 to 0x3F not zero;";
    bad_bytes = 0;
    first_bad = -1;
    for (int i = 0; i < job.k / 8; i++) begin
      byte unsigned value = mem.read_byte(job.out_addr + 64 + longint'(i));
      if (value != job.hd_bytes[i]) begin
        bad_bytes++;
        if (first_bad < 0) first_bad = i;
      end
    end
    if (bad_bytes != 0)
      return $sformatf(
          " %0d hard-decision bytes differ from the model, first at byte %0d;", bad_bytes, first_bad
      );
    return "";
  endfunction
endclass
