// HARQ combiner

module alf_harq
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int NUM_ENGINES = int'(CFG.num_engines),
    parameter type job_t = alf_job_t,
    parameter type grp_t = alf_grp_t,
    parameter type rep_t = alf_report_t,
    parameter type mem_req_t = alf_mem_req_t,
    parameter type mem_rd_rsp_t = alf_mem_rd_rsp_t,
    parameter type mem_wr_dat_t = alf_mem_wr_dat_t,
    parameter type mem_wr_rsp_t = alf_mem_wr_rsp_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_job_valid,
    output logic                          in_job_ready,
    input  job_t                          in_job,
    output logic                          out_job_valid,
    input  logic                          out_job_ready,
    output job_t                          out_job,
    input  logic                          in_grp_valid,
    output logic                          in_grp_ready,
    input  grp_t                          in_grp,
    output logic                          out_grp_valid,
    input  logic                          out_grp_ready,
    output grp_t                          out_grp,
    output logic                          rd_req_valid,
    input  logic                          rd_req_ready,
    output mem_req_t                      rd_req,
    input  logic                          rd_rsp_valid,
    output logic                          rd_rsp_ready,
    input  mem_rd_rsp_t                   rd_rsp,
    output logic                          wr_req_valid,
    input  logic                          wr_req_ready,
    output mem_req_t                      wr_req,
    output logic                          wr_dat_valid,
    input  logic                          wr_dat_ready,
    output mem_wr_dat_t                   wr_dat,
    input  logic                          wr_rsp_valid,
    output logic                          wr_rsp_ready,
    input  mem_wr_rsp_t                   wr_rsp,
    output logic                          rep_valid,
    input  logic                          rep_ready,
    output rep_t                          rep,
    output logic        [NUM_ENGINES-1:0] store_valid,
    input  logic        [NUM_ENGINES-1:0] store_ready,
    output logic        [NUM_ENGINES-1:0] store_err
);

  localparam int SRC_BEATS_W = $clog2(3 * int'(CFG.k_max) / 64 + 1);
  localparam int WBUF_CNT_W = $clog2(32 + 1);
  localparam int JOB_SEQ_W = 4;
  localparam int OUTCOME_DEPTH = 4;
  localparam int OUTCOME_CNT_W = $clog2(OUTCOME_DEPTH + 1);
  localparam int COMBINE_COPIES = 8;
  localparam int POS_PARTS = 8;
  localparam int PART_POS = POS_PER_GROUP / POS_PARTS;
  localparam int SLICE_CNT_W = 2;

  // Fields of a group that decide the combiner's handshakes
  typedef struct packed {
    logic           end_mark;
    logic           fail;
    logic [7:0]     status;
    logic           combine;
    logic           store;
    logic           src_fmt;
    logic           fmt;
    logic [K_W-1:0] k;
  } grp_flags_t;

  // Selects of the stored values, copied once per eight sums
  typedef struct packed {
    logic combine;
    logic codes;
  } stored_sel_t;

  typedef logic [PART_POS-1:0][POS_W-1:0] pos_part_t;

  logic                                                hdr_rd_valid;
  logic                                                hdr_rd_ready;
  logic        [    AXI_ADDR_W-1:0]                    hdr_rd_addr;
  logic                                                hdr_beat_valid;
  logic        [    AXI_DATA_W-1:0]                    hdr_beat_data;
  logic                                                hdr_beat_err;
  logic                                                hdr_wr_valid;
  logic                                                hdr_wr_ready;
  logic        [    AXI_ADDR_W-1:0]                    hdr_wr_addr;
  logic                                                hdr_wr_format;
  logic                                                hdr_rsp_valid;
  logic                                                hdr_rsp_err;
  logic                                                fetch_valid;
  logic                                                fetch_ready;
  logic        [    AXI_ADDR_W-1:0]                    fetch_addr;
  logic        [   SRC_BEATS_W-1:0]                    fetch_beats;
  logic                                                src_valid;
  logic                                                src_ready;
  logic        [    AXI_DATA_W-1:0]                    src_data;
  logic                                                src_err;
  logic                                                grp_on;
  logic                                                grp_slice_valid;
  logic                                                grp_slice_ready;
  logic                                                comb_grp_valid;
  logic                                                comb_grp_ready;
  grp_t                                                comb_grp;
  logic        [COMBINE_COPIES-1:0]                    copy_in_ready;
  logic        [COMBINE_COPIES-1:0]                    copy_out_valid;
  logic        [COMBINE_COPIES-1:0]                    comb_combine;
  logic        [COMBINE_COPIES-1:0]                    comb_codes;
  stored_sel_t                                         in_stored;
  stored_sel_t [COMBINE_COPIES-1:0]                    comb_stored;
  logic                                                sum_push;
  logic        [    AXI_DATA_W-1:0]                    sum_data;
  logic        [   SRC_BEATS_W-1:0]                    sum_cycle;
  logic        [    HARQ_CNT_W-1:0]                    sum_count;
  logic                                                sum_format;
  logic                                                sum_ready;
  logic                                                sum_busy;
  logic                                                quant_push;
  logic        [    AXI_DATA_W-1:0]                    quant_data;
  logic                                                sum_room;
  logic        [    AXI_ADDR_W-1:0]                    sum_addr;
  logic                                                sum_clear;
  logic                                                sum_flush;
  logic                                                sum_drop;
  logic        [    WBUF_CNT_W-1:0]                    sum_uncommitted;
  logic                                                sum_pending;
  logic        [   SRC_BEATS_W-1:0]                    sum_total;
  logic        [               1:0]                    sum_engine;
  logic                                                sum_err_clear;
  logic                                                store_room;
  logic                                                store_reserve;
  logic                                                cancel_valid;
  logic        [     JOB_SEQ_W-1:0]                    cancel_seq;
  logic                                                cancel_current;
  logic                                                cancel_passed;
  logic        [   SRC_BEATS_W-1:0]                    cancel_issued;
  logic                                                outcome_valid;
  logic        [               1:0]                    outcome_engine;
  logic                                                outcome_err;
  logic        [   NUM_ENGINES-1:0][OUTCOME_CNT_W-1:0] outcomes_owed;
  logic        [   NUM_ENGINES-1:0]                    outcome_push;
  logic        [   NUM_ENGINES-1:0]                    outcome_in_ready;
  logic        [   NUM_ENGINES-1:0][OUTCOME_CNT_W-1:0] outcome_count;
  logic                                                hdr_rep_valid;
  logic                                                hdr_rep_ready;
  rep_t                                                hdr_rep;
  logic                                                comb_rep_valid;
  logic                                                comb_rep_ready;
  rep_t                                                comb_rep;
  logic                                                rep_load;

  // Input slice parts
  grp_flags_t                                          in_flags;
  grp_flags_t                                          comb_flags;
  job_t                                                comb_job;
  pos_part_t   [     POS_PARTS-1:0]                    comb_pos;
  logic        [   SLICE_CNT_W-1:0]                    flags_count;
  logic                                                job_in_ready;
  logic                                                job_out_valid;
  logic        [   SLICE_CNT_W-1:0]                    job_count;
  logic        [     POS_PARTS-1:0]                    pos_in_ready;
  logic        [     POS_PARTS-1:0]                    pos_out_valid;
  logic        [     POS_PARTS-1:0][  SLICE_CNT_W-1:0] pos_count;
  logic        [COMBINE_COPIES-1:0][  SLICE_CNT_W-1:0] copy_count;

  // Header stage
  alf_harq_hdr #(
      .SRC_BEATS_W(SRC_BEATS_W),
      .job_t      (job_t),
      .rep_t      (rep_t)
  ) u_hdr (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_job_valid (in_job_valid),
      .in_job_ready (in_job_ready),
      .in_job       (in_job),
      .out_job_valid(out_job_valid),
      .out_job_ready(out_job_ready),
      .out_job      (out_job),
      .rd_req_valid (hdr_rd_valid),
      .rd_req_ready (hdr_rd_ready),
      .rd_req_addr  (hdr_rd_addr),
      .rd_beat_valid(hdr_beat_valid),
      .rd_beat_data (hdr_beat_data),
      .rd_beat_err  (hdr_beat_err),
      .wr_req_valid (hdr_wr_valid),
      .wr_req_ready (hdr_wr_ready),
      .wr_req_addr  (hdr_wr_addr),
      .wr_req_format(hdr_wr_format),
      .wr_rsp_valid (hdr_rsp_valid),
      .wr_rsp_err   (hdr_rsp_err),
      .fetch_valid  (fetch_valid),
      .fetch_ready  (fetch_ready),
      .fetch_addr   (fetch_addr),
      .fetch_beats  (fetch_beats),
      .rep_valid    (hdr_rep_valid),
      .rep_ready    (hdr_rep_ready),
      .rep          (hdr_rep)
  );

  // Header and source reads
  alf_harq_rd #(
      .SRC_BEATS_W (SRC_BEATS_W),
      .JOB_SEQ_W   (JOB_SEQ_W),
      .mem_req_t   (mem_req_t),
      .mem_rd_rsp_t(mem_rd_rsp_t)
  ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .hdr_req_valid (hdr_rd_valid),
      .hdr_req_ready (hdr_rd_ready),
      .hdr_req_addr  (hdr_rd_addr),
      .hdr_beat_valid(hdr_beat_valid),
      .hdr_beat_data (hdr_beat_data),
      .hdr_beat_err  (hdr_beat_err),
      .fetch_valid   (fetch_valid),
      .fetch_ready   (fetch_ready),
      .fetch_addr    (fetch_addr),
      .fetch_beats   (fetch_beats),
      .cancel_valid  (cancel_valid),
      .cancel_seq    (cancel_seq),
      .cancel_current(cancel_current),
      .cancel_passed (cancel_passed),
      .cancel_issued (cancel_issued),
      .src_valid     (src_valid),
      .src_ready     (src_ready),
      .src_data      (src_data),
      .src_err       (src_err),
      .rd_req_valid  (rd_req_valid),
      .rd_req_ready  (rd_req_ready),
      .rd_req        (rd_req),
      .rd_rsp_valid  (rd_rsp_valid),
      .rd_rsp_ready  (rd_rsp_ready),
      .rd_rsp        (rd_rsp)
  );

  // Register the incoming groups. The job flags of a group select the sums of all 64 values, so
  // they must start at a flop next to the combine logic and not at the input port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grp_on <= 1'b0;
    else grp_on <= 1'b1;
  end

  assign grp_slice_valid = in_grp_valid && grp_on;
  assign in_grp_ready = grp_slice_ready && grp_on;

  // Split the slice into parts with pointers of their own, so that no pointer selects more than
  // about 450 bits. The combiner's ready moves only the pointers and counts of the parts.
  always_comb begin
    in_flags.end_mark = in_grp.end_mark;
    in_flags.fail = in_grp.fail;
    in_flags.status = in_grp.status;
    in_flags.combine = in_grp.job.harq_combine;
    in_flags.store = in_grp.job.harq_store;
    in_flags.src_fmt = in_grp.job.harq_src_fmt;
    in_flags.fmt = in_grp.job.harq_fmt;
    in_flags.k = in_grp.job.k;
  end

  alf_harq_slice_part #(
      .T(grp_flags_t)
  ) u_flags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grp_slice_valid),
      .in_ready (grp_slice_ready),
      .in_data  (in_flags),
      .out_valid(comb_grp_valid),
      .out_ready(comb_grp_ready),
      .out_data (comb_flags),
      .count    (flags_count)
  );

  // Register the rest of the job
  alf_harq_slice_part #(
      .T(job_t)
  ) u_job (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grp_slice_valid),
      .in_ready (job_in_ready),
      .in_data  (in_grp.job),
      .out_valid(job_out_valid),
      .out_ready(comb_grp_ready),
      .out_data (comb_job),
      .count    (job_count)
  );

  // Register the positions, eight per part
  for (genvar p = 0; p < POS_PARTS; p++) begin : g_pos
    alf_harq_slice_part #(
        .T(pos_part_t)
    ) u_part (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (grp_slice_valid),
        .in_ready (pos_in_ready[p]),
        .in_data  (in_grp.pos[p*PART_POS+:PART_POS]),
        .out_valid(pos_out_valid[p]),
        .out_ready(comb_grp_ready),
        .out_data (comb_pos[p]),
        .count    (pos_count[p])
    );
  end

  // Copy the combine and source format flags once per eight sums, because one register cannot
  // drive the stored-value selects of all 64 sums within a cycle
  assign in_stored = '{
          combine: in_grp.job.harq_combine,
          codes: in_grp.job.harq_combine && in_grp.job.harq_src_fmt
      };

  for (genvar c = 0; c < COMBINE_COPIES; c++) begin : g_combine
    alf_harq_slice_part #(
        .T(stored_sel_t)
    ) u_copy (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (grp_slice_valid),
        .in_ready (copy_in_ready[c]),
        .in_data  (in_stored),
        .out_valid(copy_out_valid[c]),
        .out_ready(comb_grp_ready),
        .out_data (comb_stored[c]),
        .count    (copy_count[c])
    );

    assign comb_combine[c] = comb_stored[c].combine;
    assign comb_codes[c]   = comb_stored[c].codes;
  end

  // Join the parts into the group that the combine stage sees
  always_comb begin
    comb_grp = '0;
    comb_grp.end_mark = comb_flags.end_mark;
    comb_grp.fail = comb_flags.fail;
    comb_grp.status = comb_flags.status;
    comb_grp.job = comb_job;
    comb_grp.job.harq_combine = comb_flags.combine;
    comb_grp.job.harq_store = comb_flags.store;
    comb_grp.job.harq_src_fmt = comb_flags.src_fmt;
    comb_grp.job.harq_fmt = comb_flags.fmt;
    comb_grp.job.k = comb_flags.k;
    for (int p = 0; p < POS_PARTS; p++) begin
      comb_grp.pos[p*PART_POS+:PART_POS] = comb_pos[p];
    end
  end

  // Combine
  alf_harq_comb #(
      .grp_t      (grp_t),
      .rep_t      (rep_t),
      .SRC_BEATS_W(SRC_BEATS_W),
      .WBUF_CNT_W (WBUF_CNT_W),
      .JOB_SEQ_W  (JOB_SEQ_W),
      .COPIES     (COMBINE_COPIES)
  ) u_comb (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (comb_grp_valid),
      .in_ready       (comb_grp_ready),
      .in_grp         (comb_grp),
      .in_combine     (comb_combine),
      .in_codes       (comb_codes),
      .out_valid      (out_grp_valid),
      .out_ready      (out_grp_ready),
      .out_grp        (out_grp),
      .src_valid      (src_valid),
      .src_ready      (src_ready),
      .src_data       (src_data),
      .src_err        (src_err),
      .cancel_valid   (cancel_valid),
      .cancel_seq     (cancel_seq),
      .cancel_current (cancel_current),
      .cancel_passed  (cancel_passed),
      .cancel_issued  (cancel_issued),
      .sum_push       (sum_push),
      .sum_data       (sum_data),
      .sum_cycle      (sum_cycle),
      .sum_count      (sum_count),
      .sum_format     (sum_format),
      .sum_room       (sum_ready),
      .sum_busy       (sum_busy),
      .sum_addr       (sum_addr),
      .sum_total      (sum_total),
      .sum_engine     (sum_engine),
      .sum_clear      (sum_clear),
      .sum_flush      (sum_flush),
      .sum_drop       (sum_drop),
      .sum_err_clear  (sum_err_clear),
      .sum_uncommitted(sum_uncommitted),
      .sum_pending    (sum_pending),
      .store_room     (store_room),
      .rep_valid      (comb_rep_valid),
      .rep_ready      (comb_rep_ready),
      .rep            (comb_rep)
  );

  // Quantize and pack
  alf_harq_quant #(
      .CYCLE_W(SRC_BEATS_W)
  ) u_quant (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_push),
      .in_ready (sum_ready),
      .in_sums  (sum_data),
      .in_cycle (sum_cycle),
      .in_count (sum_count),
      .in_format(sum_format),
      .drop     (sum_drop),
      .busy     (sum_busy),
      .out_push (quant_push),
      .out_data (quant_data),
      .out_room (sum_room)
  );

  // Header and sum writes
  alf_harq_wr #(
      .SRC_BEATS_W (SRC_BEATS_W),
      .mem_req_t   (mem_req_t),
      .mem_wr_dat_t(mem_wr_dat_t),
      .mem_wr_rsp_t(mem_wr_rsp_t)
  ) u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .hdr_req_valid (hdr_wr_valid),
      .hdr_req_ready (hdr_wr_ready),
      .hdr_req_addr  (hdr_wr_addr),
      .hdr_req_format(hdr_wr_format),
      .hdr_rsp_valid (hdr_rsp_valid),
      .hdr_rsp_err   (hdr_rsp_err),
      .push          (quant_push),
      .push_data     (quant_data),
      .room          (sum_room),
      .job_addr      (sum_addr),
      .job_clear     (sum_clear),
      .job_total     (sum_total),
      .job_engine    (sum_engine),
      .err_clear     (sum_err_clear),
      .flush         (sum_flush),
      .drop          (sum_drop),
      .uncommitted   (sum_uncommitted),
      .pending       (sum_pending),
      .reserve       (store_reserve),
      .outcome_valid (outcome_valid),
      .outcome_engine(outcome_engine),
      .outcome_err   (outcome_err),
      .wr_req_valid  (wr_req_valid),
      .wr_req_ready  (wr_req_ready),
      .wr_req        (wr_req),
      .wr_dat_valid  (wr_dat_valid),
      .wr_dat_ready  (wr_dat_ready),
      .wr_dat        (wr_dat),
      .wr_rsp_valid  (wr_rsp_valid),
      .wr_rsp_ready  (wr_rsp_ready),
      .wr_rsp        (wr_rsp)
  );

  // Store outcomes, one queue per engine. The last sum request of a job reserves its entry, and
  // is issued only when there is room, because its response can return before the end mark leaves.
  assign store_room = 32'(outcomes_owed[sum_engine]) < OUTCOME_DEPTH;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_outcome
    assign outcome_push[e] = outcome_valid && 32'(outcome_engine) == e;

    alf_fifo #(
        .T    (logic),
        .DEPTH(OUTCOME_DEPTH)
    ) u_outcome (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (outcome_push[e]),
        .in_ready (outcome_in_ready[e]),
        .in_data  (outcome_err),
        .out_valid(store_valid[e]),
        .out_ready(store_ready[e]),
        .out_data (store_err[e]),
        .count    (outcome_count[e])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) outcomes_owed[e] <= '0;
      else
        outcomes_owed[e] <= outcomes_owed[e] + OUTCOME_CNT_W'(store_reserve && 32'(sum_engine) == e) -
            OUTCOME_CNT_W'(store_valid[e] && store_ready[e]);
    end
  end

  // Merge the two report sources into one register, combine side first
  assign rep_load = !rep_valid || rep_ready;
  assign comb_rep_ready = rep_load && comb_rep_valid;
  assign hdr_rep_ready = rep_load && !comb_rep_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rep_valid <= 1'b0;
    else if (rep_load) rep_valid <= comb_rep_valid || hdr_rep_valid;
  end

  always_ff @(posedge clk) begin
    if (rep_load) rep <= comb_rep_valid ? comb_rep : hdr_rep;
  end

`ifndef SYNTHESIS
  a_rep_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rep_valid && !rep_ready |=> rep_valid && $stable(
      rep
  ));
  a_rep_engine :
  assert property (@(posedge clk) disable iff (!rst_n) rep_valid |-> rep.engine_valid);
  a_rep_status :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rep_valid |-> rep.status inside {ST_HARQ_MISMATCH, ST_BUS_ERROR, ST_INPUT_LABEL,
                                                    ST_INPUT_SHORT, ST_INPUT_LONG, ST_INPUT_TIMEOUT});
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
                   !rst_n && reset_applied |-> !rep_valid && store_valid == '0 && !in_grp_ready);
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_outcome_check
    a_outcome_room :
    assert property (@(posedge clk) disable iff (!rst_n) outcome_push[e] |-> outcome_in_ready[e]);
    a_outcome_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
                     outcome_count[e] <= outcomes_owed[e] && 32'(outcomes_owed[e]) <= OUTCOME_DEPTH);
  end

  a_parts_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_count == flags_count && pos_count == {POS_PARTS{flags_count}} &&
                       copy_count == {COMBINE_COPIES{flags_count}});
  a_parts_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_in_ready == grp_slice_ready && job_out_valid == comb_grp_valid &&
                       pos_in_ready == {POS_PARTS{grp_slice_ready}} &&
                       pos_out_valid == {POS_PARTS{comb_grp_valid}} &&
                       copy_in_ready == {COMBINE_COPIES{grp_slice_ready}} &&
                       copy_out_valid == {COMBINE_COPIES{comb_grp_valid}});

  a_reserve_room :
  assert property (@(posedge clk) disable iff (!rst_n) store_reserve |-> store_room);
  a_outcome_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
                   outcome_valid |-> 32'(outcome_engine) < NUM_ENGINES);

  // Track the jobs handed to rate recovery that are still owed their end mark
  job_t owed[$];
  logic owed_match;

  function automatic job_t without_counts(job_t job);
    job_t named;
    named = job;
    named.clip_count = '0;
    named.nonzero_count = '0;
    return named;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed.delete();
    end else begin
      if (in_grp_valid && in_grp_ready && in_grp.end_mark && owed.size() > 0) begin
        void'(owed.pop_front());
      end
      if (out_job_valid && out_job_ready) owed.push_back(out_job);
    end
  end

  always_comb begin
    owed_match = 1'b0;
    if (owed.size() > 0) owed_match = without_counts(owed[0]) == without_counts(in_grp.job);
  end

  a_grp_job_owed :
  assert property (@(posedge clk) disable iff (!rst_n) in_grp_valid |-> owed_match);
`endif

endmodule
