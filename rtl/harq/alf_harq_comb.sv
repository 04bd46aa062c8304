// HARQ combine and end marks

module alf_harq_comb
  import alf_pkg::*;
#(
    parameter type grp_t = alf_grp_t,
    parameter type rep_t = alf_report_t,
    parameter int SRC_BEATS_W = 10,
    parameter int WBUF_CNT_W = 6,
    parameter int JOB_SEQ_W = 4,
    parameter int COPIES = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  grp_t                   in_grp,
    input  logic [     COPIES-1:0] in_combine,
    input  logic [     COPIES-1:0] in_codes,
    output logic                   out_valid,
    input  logic                   out_ready,
    output grp_t                   out_grp,
    input  logic                   src_valid,
    output logic                   src_ready,
    input  logic [ AXI_DATA_W-1:0] src_data,
    input  logic                   src_err,
    output logic                   cancel_valid,
    output logic [  JOB_SEQ_W-1:0] cancel_seq,
    input  logic                   cancel_current,
    input  logic                   cancel_passed,
    input  logic [SRC_BEATS_W-1:0] cancel_issued,
    output logic                   sum_push,
    output logic [ AXI_DATA_W-1:0] sum_data,
    output logic [SRC_BEATS_W-1:0] sum_cycle,
    output logic [ HARQ_CNT_W-1:0] sum_count,
    output logic                   sum_format,
    input  logic                   sum_room,
    input  logic                   sum_busy,
    output logic [ AXI_ADDR_W-1:0] sum_addr,
    output logic [SRC_BEATS_W-1:0] sum_total,
    output logic [            1:0] sum_engine,
    output logic                   sum_clear,
    output logic                   sum_flush,
    output logic                   sum_drop,
    output logic                   sum_err_clear,
    input  logic [ WBUF_CNT_W-1:0] sum_uncommitted,
    input  logic                   sum_pending,
    input  logic                   store_room,
    output logic                   rep_valid,
    input  logic                   rep_ready,
    output rep_t                   rep
);

  localparam int VALUES = AXI_DATA_W / 8;
  localparam int BEATS = 3;
  localparam int SUM_MAX = HARQ_MAX;
  localparam int CLIP_MAX = (1 << (CH_W - 1)) - 1;
  localparam int COPY_SUMS = VALUES / COPIES;
  localparam int HALVES = 2;

  typedef enum logic {
    S_RUN,
    S_END
  } state_e;

  typedef logic [VALUES-1:0][CH_W-1:0] part_t;

  state_e                               state;
  logic                                 ports_on;
  logic                                 item_valid;
  logic   [            1:0]             beat;
  logic   [     COPIES-1:0][ BEATS-1:0] beat_sel;
  logic   [     COPIES-1:0][HALVES-1:0] half_sel;
  logic   [SRC_BEATS_W-1:0]             cycle_index;
  logic   [SRC_BEATS_W-1:0]             cycle_total;
  logic   [SRC_BEATS_W-1:0]             src_used;
  logic   [SRC_BEATS_W-1:0]             src_total;
  logic   [SRC_BEATS_W-1:0]             dst_total;
  logic   [SRC_BEATS_W-1:0]             job_src_total;
  logic                                 bad;
  logic                                 bad_now;
  part_t                                part0;
  part_t                                part1;
  part_t                                part_now;
  logic   [     VALUES-1:0][HARQ_W-1:0] sums_now;
  logic   [     VALUES-1:0][HARQ_W-1:0] stored_values;
  logic   [     VALUES-1:0][  CH_W-1:0] new_values;
  part_t  [      BEATS-1:0]             beat_values;
  logic                                 active;
  logic                                 combine;
  logic                                 store;
  logic                                 src_codes;
  logic                                 dst_codes;
  logic                                 src_pop;
  logic                                 out_free;
  logic                                 step;
  logic                                 step_ok;
  logic                                 pass;
  logic                                 drop_group;
  logic                                 to_end;
  logic                                 drain;
  logic                                 end_fail;
  logic   [            7:0]             end_status;
  logic                                 end_done;
  logic                                 src_take;
  logic                                 failing;
  logic   [  JOB_SEQ_W-1:0]             job_seq;
  logic                                 target_valid;
  logic   [SRC_BEATS_W-1:0]             src_target;
  logic   [SRC_BEATS_W-1:0]             total_now;
  logic                                 src_done;
  logic                                 store_done;
  grp_t                                 group_out;

  // Hold every ready low until reset has been released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ports_on <= 1'b0;
    else ports_on <= 1'b1;
  end

  assign item_valid = in_valid && ports_on;
  assign combine = in_grp.job.harq_combine;
  assign store = in_grp.job.harq_store;
  assign active = combine || store;
  assign out_free = !out_valid || out_ready;
  assign bad_now = bad;
  assign src_codes = combine && in_grp.job.harq_src_fmt;
  assign dst_codes = in_grp.job.harq_fmt;

  // Count cycles and both buffers in beats; a 4-bit beat holds two cycles of values
  assign cycle_total = SRC_BEATS_W'(3 * (32'(in_grp.job.k) >> 6));
  assign src_total = src_codes ? SRC_BEATS_W'(3 * (32'(in_grp.job.k) >> 7)) : cycle_total;
  assign dst_total = dst_codes ? SRC_BEATS_W'(3 * (32'(in_grp.job.k) >> 7)) : cycle_total;

  // Pick the channel values of this beat: byte 3i+c of a group is value c of position i
  always_comb begin
    for (int b = 0; b < BEATS; b++) begin
      for (int j = 0; j < VALUES; j++) begin
        beat_values[b][j] = in_grp.pos[(b*VALUES+j)/3][CH_W*((b*VALUES+j)%3)+:CH_W];
      end
    end
    for (int j = 0; j < VALUES; j++) begin
      if (beat_sel[j/COPY_SUMS][0]) new_values[j] = beat_values[0][j];
      else if (beat_sel[j/COPY_SUMS][1]) new_values[j] = beat_values[1][j];
      else new_values[j] = beat_values[2][j];
    end
  end

  // Pick the stored values: a source byte, or the level of a code from this cycle's half beat
  always_comb begin
    for (int j = 0; j < VALUES; j++) begin
      logic [HARQ_CODE_W-1:0] code;
      if (half_sel[j/COPY_SUMS][1]) code = src_data[HARQ_CODE_W*(VALUES+j)+:HARQ_CODE_W];
      else code = src_data[HARQ_CODE_W*j+:HARQ_CODE_W];
      if (!in_combine[j/COPY_SUMS]) stored_values[j] = '0;
      else if (in_codes[j/COPY_SUMS]) stored_values[j] = harq_level(code);
      else stored_values[j] = src_data[HARQ_W*j+:HARQ_W];
    end
  end

  // Add, saturate and clip. Neither limit is counted, as CLIP_COUNT counts input clips only.
  always_comb begin
    for (int j = 0; j < VALUES; j++) begin
      logic signed [HARQ_W:0] stored;
      logic signed [HARQ_W:0] total;
      stored = (HARQ_W + 1)'($signed(stored_values[j]));
      total  = stored + (HARQ_W + 1)'($signed(new_values[j]));
      if (total > (HARQ_W + 1)'(SUM_MAX)) total = (HARQ_W + 1)'(SUM_MAX);
      if (total < -(HARQ_W + 1)'(SUM_MAX)) total = -(HARQ_W + 1)'(SUM_MAX);
      sums_now[j] = HARQ_W'(total);
      if (total > (HARQ_W + 1)'(CLIP_MAX)) part_now[j] = CH_W'(CLIP_MAX);
      else if (total < -(HARQ_W + 1)'(CLIP_MAX)) part_now[j] = CH_W'(-CLIP_MAX);
      else part_now[j] = CH_W'(total);
    end
  end

  // Assemble the clipped group from the three beats
  always_comb begin
    group_out = in_grp;
    for (int p = 0; p < POS_PER_GROUP; p++) begin
      for (int c = 0; c < BEATS; c++) begin
        int v;
        v = 3 * p + c;
        if (v < VALUES) group_out.pos[p][CH_W*c+:CH_W] = part0[v];
        else if (v < 2 * VALUES) group_out.pos[p][CH_W*c+:CH_W] = part1[v-VALUES];
        else group_out.pos[p][CH_W*c+:CH_W] = part_now[v-2*VALUES];
      end
    end
  end

  // Step one beat of a combining or storing group
  assign step = (state == S_RUN) && item_valid && active && !in_grp.end_mark && !bad_now &&
      (!combine || src_valid) && (!store || sum_room) && (beat != 2'd2 || out_free);
  assign step_ok = step && !(combine && src_err);
  assign pass = (state == S_RUN) && item_valid && !active && out_free;
  assign drop_group = (state == S_RUN) && item_valid && active && !in_grp.end_mark && bad_now;
  assign to_end = (state == S_RUN) && item_valid && active && in_grp.end_mark;

  // Cancel the source reads of a failing job, and note how many beats were requested for it
  assign failing = bad || ((state == S_END) && in_grp.fail);
  assign cancel_valid = bad || ((state == S_END) && in_grp.fail && combine);
  assign cancel_seq = job_seq;
  assign total_now = item_valid ? src_total : job_src_total;

  // Finish the job. A good end mark leaves once its sums are requested, without waiting for their
  // responses. A failing job first drains its requested source beats and settles its writes. An
  // input failure decides the status over a bus error of the same job.
  assign drain = (state == S_END) && combine && failing && target_valid && (src_used != src_target);
  assign end_fail = in_grp.fail || bad_now;
  assign end_status = in_grp.fail ? in_grp.status : 8'(ST_BUS_ERROR);
  assign src_done = !combine ||
      (failing ? (target_valid && src_used == src_target) : (src_used == src_total));
  assign store_done = !store ||
      ((sum_uncommitted == '0) && !sum_busy && (!end_fail || !sum_pending));
  assign end_done = (state == S_END) && src_done && store_done && out_free &&
      (!end_fail || !rep_valid);
  assign sum_err_clear = end_done && store && end_fail;

  // Pop a 4-bit source beat after its second half, or at once when it failed the job, so a
  // failing job never leaves half a beat for the next one
  assign src_pop = !src_codes || cycle_index[0] || src_err;
  assign src_take = (step && combine && src_pop) || (drain && src_valid);
  assign src_ready = src_take;
  assign in_ready = pass || drop_group || (step_ok && beat == 2'd2) || end_done;

  assign sum_push = step_ok && store;
  assign sum_data = sums_now;
  assign sum_cycle = cycle_index;
  assign sum_count = in_grp.job.harq_count;
  assign sum_format = dst_codes;
  // Request the last sums only with an outcome entry free, as that request reserves it, and only
  // once the quantize stage has handed over the last beat
  assign sum_flush = (state == S_END) && store && !end_fail && store_room && !sum_busy;
  // Drop unrequested sums as soon as the job is known to fail, so no more of it is written
  assign sum_drop = item_valid && active && store && (bad_now || (state == S_END && in_grp.fail)) &&
      ((sum_uncommitted != '0) || sum_busy);
  assign sum_clear = end_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_RUN;
      beat <= '0;
      beat_sel <= {COPIES{BEATS'(1)}};
      half_sel <= {COPIES{HALVES'(1)}};
      cycle_index <= '0;
      src_used <= '0;
      bad <= 1'b0;
      out_valid <= 1'b0;
      rep_valid <= 1'b0;
      sum_addr <= '0;
      sum_total <= '0;
      sum_engine <= '0;
      job_src_total <= '0;
      job_seq <= '0;
      target_valid <= 1'b0;
      src_target <= '0;
    end else begin
      if (src_take) src_used <= src_used + SRC_BEATS_W'(1);
      if (step && combine && src_err) bad <= 1'b1;

      if (step_ok) beat <= (beat == 2'd2) ? '0 : beat + 2'd1;
      else if (drop_group || (step && !step_ok)) beat <= '0;

      // Keep one-hot copies of the beat for the wide selects, one per eight sums, so the counter
      // drives only the step. Each copy rotates its own bits, so synthesis does not merge them.
      for (int c = 0; c < COPIES; c++) begin
        if (step_ok) beat_sel[c] <= {beat_sel[c][BEATS-2:0], beat_sel[c][BEATS-1]};
        else if (drop_group || (step && !step_ok)) beat_sel[c] <= BEATS'(1);
      end

      // Count the cycles of the job, and keep copies of its half-beat phase for the code selects
      if (step_ok) cycle_index <= cycle_index + SRC_BEATS_W'(1);
      for (int c = 0; c < COPIES; c++) begin
        if (step_ok) half_sel[c] <= {half_sel[c][0], half_sel[c][HALVES-1]};
      end

      if (step) begin
        sum_addr <= in_grp.job.harq_dst_addr + AXI_ADDR_W'(HDR_BYTES);
        sum_total <= dst_total;
        sum_engine <= in_grp.job.engine;
        job_src_total <= src_total;
      end

      if (cancel_valid && !target_valid) begin
        target_valid <= 1'b1;
        if (cancel_current) src_target <= cancel_issued;
        else if (cancel_passed) src_target <= total_now;
        else src_target <= '0;
      end

      if (to_end) state <= S_END;
      if (end_done) begin
        state <= S_RUN;
        src_used <= '0;
        bad <= 1'b0;
        target_valid <= 1'b0;
        cycle_index <= '0;
        half_sel <= {COPIES{HALVES'(1)}};
        if (combine) job_seq <= job_seq + JOB_SEQ_W'(1);
      end

      if (pass || (step_ok && beat == 2'd2) || end_done) out_valid <= 1'b1;
      else if (out_ready) out_valid <= 1'b0;

      if (end_done && end_fail) rep_valid <= 1'b1;
      else if (rep_ready) rep_valid <= 1'b0;
    end
  end

  // Output group and the first two beats. Load these wide registers on flops alone, because the
  // step decision is too late to enable them. A beat register takes every cycle of its beat and the
  // output register every free cycle, and only the valid flag waits for the decision.
  always_ff @(posedge clk) begin
    for (int j = 0; j < VALUES; j++) begin
      if (beat_sel[j/COPY_SUMS][0]) part0[j] <= part_now[j];
      if (beat_sel[j/COPY_SUMS][1]) part1[j] <= part_now[j];
    end
    if (out_free) begin
      if (state == S_END) begin
        out_grp <= in_grp;
        out_grp.fail <= end_fail;
        out_grp.status <= end_fail ? end_status : '0;
      end else if (active) out_grp <= group_out;
      else out_grp <= in_grp;
    end
    if (end_done && end_fail) begin
      rep <= '0;
      rep.qid <= in_grp.job.qid;
      rep.rob_idx <= in_grp.job.rob_idx;
      rep.engine <= in_grp.job.engine;
      rep.engine_valid <= 1'b1;
      rep.status <= end_status;
    end
  end

  // Stored value of a 4-bit code, sign and magnitude; the code 0b1000 reads as 0. It sits here and
  // not in alf_pkg, so that the package keeps no line of its own for coverage.
  function automatic logic signed [HARQ_W-1:0] harq_level(logic [HARQ_CODE_W-1:0] code);
    logic [HARQ_W-1:0] level;
    level = HARQ_W'(HARQ_LEVELS[code[HARQ_CODE_W-2:0]]);
    return code[HARQ_CODE_W-1] ? -level : level;
  endfunction

`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && !in_ready |=> in_valid && $stable(
      in_grp
  ));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_grp
  ));
  a_rep_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rep_valid && !rep_ready |=> rep_valid && $stable(
      rep
  ));
  a_end_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == S_END |-> in_valid && in_grp.end_mark && active);
  a_src_bound :
  assert property (@(posedge clk) disable iff (!rst_n) src_take |-> src_used < src_total);
  a_combine_copies :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_combine == {COPIES{combine}});
  a_codes_copies :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_codes == {COPIES{src_codes}});
  a_half_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   half_sel == {COPIES{HALVES'(1) << cycle_index[0]}});
  a_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) beat <= 2'd2);
  a_beat_copy :
  assert property (@(posedge clk) disable iff (!rst_n) beat_sel == {COPIES{BEATS'(1) << beat}});
  a_fail_status :
  assert property (@(posedge clk) disable iff (!rst_n)
                   to_end && in_grp.fail |-> in_grp.status inside {ST_INPUT_LABEL, ST_INPUT_SHORT,
                                                                  ST_INPUT_LONG, ST_INPUT_TIMEOUT});
  a_fail_traffic_done :
  assert property (@(posedge clk) disable iff (!rst_n)
                   end_done && end_fail |-> (!combine || (target_valid && src_used == src_target)) &&
                       (!store || (sum_uncommitted == '0 && !sum_pending && !sum_push && !sum_busy)));
  a_good_source_used :
  assert property (@(posedge clk) disable iff (!rst_n)
                   end_done && !end_fail |-> !combine || src_used == src_total);
  a_target_bound :
  assert property (@(posedge clk) disable iff (!rst_n) target_valid |-> src_target <= total_now);
  a_good_end_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
                   to_end && !in_grp.fail && !bad_now |-> beat == '0);
  // A good job takes 3K/64 cycles, an even number, so it ends on a whole 4-bit beat
  a_good_end_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
                   to_end && !in_grp.fail && !bad_now |-> cycle_index == cycle_total &&
                       !cycle_index[0]);
  a_cycle_bound :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> cycle_index < cycle_total);
  // The second half of a 4-bit beat is the beat that the first half used
  a_half_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   step_ok && src_codes && !cycle_index[0] |=> src_valid && $stable(
      src_data
  ));

  // Judge the ports in reset only after the flops have seen a reset event. Before the first
  // fall of rst_n or the first clock edge in reset they hold the simulator's initial values,
  // which the level-sensitive reset of the silicon never shows.
  logic reset_applied;
  initial reset_applied = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk)
                   !rst_n && reset_applied |-> !out_valid && !in_ready && !rep_valid && !src_ready);
`endif

endmodule
