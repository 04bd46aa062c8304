// Coded stream sink

class alf_cod_sink;
  stream_vif_t vif;
  alf_job plans[int unsigned];
  chandle models[int unsigned];
  int received[int unsigned];
  longint last_beat_cycle[int unsigned];
  bit open_block;
  int unsigned open_tag;

  alf_bit_src bits;
  int last_block = -1;
  int ready_pct = 100;

  // Long holds of the coded stream, in chances per 100,000 cycles
  int hold_chance;
  int hold_max = 2000;
  longint hold_until;
  int beats_total;
  int beats_bad;

  function new(stream_vif_t vif, alf_bit_src bits);
    this.vif  = vif;
    this.bits = bits;
  endfunction

  // Blocks follow the order of their bit requests
  function void check_block_order(int unsigned tag);
    int position = -1;
    foreach (bits.req_order[i]) if (bits.req_order[i] == tag) position = i;
    if (position <= last_block)
      alf_log::fail($sformatf(
                    "coded block of tag 0x%08h out of request order (request %0d after %0d)",
                    tag,
                    position,
                    last_block
                    ));
    last_block = position;
  endfunction

  function bit coin(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function void register(alf_job job, chandle model);
    plans[job.tag] = job;
    models[job.tag] = model;
    received[job.tag] = 0;
  endfunction

  // Forget every job after a reset of the block
  function void abandon();
    plans.delete();
    models.delete();
    received.delete();
    open_block = 1'b0;
    last_block = -1;
  endfunction

  // Compare one beat with the model
  function void check_beat(bit [127:0] data, bit [39:0] user, bit last);
    int unsigned tag = user[31:0];
    alf_job job;
    chandle model;
    int index;
    int beats;
    bit [127:0] expected;
    int count;
    string problems;

    beats_total++;
    if (!plans.exists(tag)) begin
      alf_log::fail($sformatf("coded beat with unknown tag 0x%08h", tag));
      beats_bad++;
      return;
    end
    if (open_block && open_tag != tag)
      alf_log::fail($sformatf(
                    "coded beat of tag 0x%08h inside the block of tag 0x%08h", tag, open_tag));
    job = plans[tag];
    model = models[tag];
    index = received[tag];
    beats = alf_dpi_enc_beats(model);
    if (!open_block) check_block_order(tag);
    problems = "";
    if (!job.allowed[ALF_ST_OK])
      problems = {problems, " coded beat of a job that must fail;"};
    if (index >= beats) begin
      problems = {problems, $sformatf(" beat %0d of a %0d-beat block;", index, beats)};
    end else begin
      for (int w = 0; w < 4; w++) expected[32*w+:32] = 32'(alf_dpi_enc_beat_word(model, index, w));
      count = alf_dpi_enc_beat_count(model, index);
      if (data != expected)
        problems = {
          problems, $sformatf(" beat %0d data 0x%032h, model 0x%032h;", index, data, expected)
        };
      if (int'(user[39:32]) != count)
        problems = {
          problems, $sformatf(" beat %0d bit count %0d, model %0d;", index, user[39:32], count)
        };
      if (last != (index == beats - 1))
        problems = {problems, $sformatf(" TLAST %0d on beat %0d of %0d;", last, index, beats)};
    end
    received[tag] = index + 1;
    open_block = !last;
    open_tag = tag;
    if (last) last_beat_cycle[tag] = longint'(now_cycle);
    if (problems != "") begin
      beats_bad++;
      alf_log::fail({$sformatf("tag 0x%08h:", tag), problems});
    end
  endfunction

  // After the completions: a good job sent every beat, a failed one none
  function void final_check();
    foreach (plans[tag]) begin
      alf_job job = plans[tag];
      int beats = alf_dpi_enc_beats(models[tag]);
      if (job.seen_status < 0) continue;
      // A record write error comes after the coded beats of the block
      if (job.seen_status == ALF_ST_OK || job.cpl_write_error) begin
        alf_log::check(received[tag] == beats, $sformatf(
                       "encode tag 0x%08h sent %0d of %0d coded beats", tag, received[tag], beats));
        if (last_beat_cycle.exists(tag))
          alf_log::check(job.done_cycle > last_beat_cycle[tag], $sformatf(
                         "encode tag 0x%08h completed after its last coded beat", tag));
      end else
        alf_log::check(received[tag] == 0, $sformatf(
                       "encode tag 0x%08h failed with status %0d and sent %0d coded beats",
                       tag,
                       job.seen_status,
                       received[tag]
                       ));
    end
  endfunction

  task run();
    vif.cod_tready <= 1'b0;
    fork
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          vif.cod_tready <= 1'b0;
          open_block = 1'b0;
          continue;
        end
        if (vif.cod_tvalid && vif.cod_tready) check_beat(vif.cod_tdata, vif.cod_tuser, vif.cod_tlast);
        if (hold_chance > 0 && int'($urandom_range(99999)) < hold_chance)
          hold_until = longint'(now_cycle) + longint'($urandom_range(hold_max, hold_max / 4));
        vif.cod_tready <= coin(ready_pct) && longint'(now_cycle) >= hold_until;
      end
    join_none
  endtask
endclass
