// Priority dispatch

module alf_sched_dispatch
  import alf_pkg::*;
  import alf_sched_pkg::*;
#(
    parameter int NUM_ENGINES = 4
) (
    input logic                  clk,
    // Assertions use rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic                  rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [NUM_QUEUES-1:0] enable,

    input  logic            [            NUM_QUEUES-1:0]                 head_valid,
    input  logic            [            NUM_QUEUES-1:0]                 head_good,
    input  logic            [            NUM_QUEUES-1:0][    SLOT_W-1:0] head_slot,
    input  logic            [            NUM_QUEUES-1:0][  STATUS_W-1:0] head_status,
    input  logic            [            NUM_QUEUES-1:0][   BOUND_W-1:0] head_bound,
    input  logic            [            NUM_QUEUES-1:0][RING_IDX_W-1:0] head_index,
    input  alf_sched_harq_t                                              head_harq  [NUM_QUEUES],
    input  logic            [            NUM_QUEUES-1:0]                 head_hazard,
    output logic                                                         pop_valid,
    output logic            [               QUEUE_W-1:0]                 pop_queue,
    output logic                                                         read_valid,
    output logic            [             SLOT_ID_W-1:0]                 read_slot,
    input  alf_sched_desc_t                                              pop_desc,
    input  logic                                                         pop_store,
    input  logic            [AXI_ADDR_W-1:HARQ_ADDR_LSB]                 pop_dst,
    input  alf_sched_snap_t                                              snap_rdata,

    input  logic             [NUM_QUEUES-1:0]            room,
    input  logic             [NUM_QUEUES-1:0][ROB_W-1:0] rob_tail,
    output logic                                         alloc_valid,
    output logic             [   QUEUE_W-1:0]            alloc_queue,
    output logic                                         alloc_external,
    output logic                                         entry_valid,
    output logic             [ENTRY_ID_W-1:0]            entry_id,
    output alf_sched_entry_t                             entry,
    output logic                                         fail_valid,
    input  logic                                         fail_ready,
    output alf_report_t                                  fail_report,

    input  logic [NUM_ENGINES-1:0] eng_idle,
    input  logic [NUM_ENGINES-1:0] eng_eligible,
    output logic                   assign_valid,
    output logic [            1:0] assign_engine,
    output logic [ ENTRY_ID_W-1:0] assign_entry,
    output logic [    BOUND_W-1:0] assign_bound,

    output logic                              store_valid,
    output logic [            ENTRY_ID_W-1:0] store_entry,
    output logic [AXI_ADDR_W-1:HARQ_ADDR_LSB] store_dst,

    output logic     job_valid,
    input  logic     job_ready,
    output alf_job_t job,
    output logic     enc_job_valid,
    input  logic     enc_job_ready,
    output alf_job_t enc_job
);

  logic [NUM_QUEUES-1:0] head_encode;
  logic [NUM_QUEUES-1:0] go;
  logic [QUEUE_W-1:0] queue;
  logic [1:0] engine;
  logic fire;

  logic job_busy;
  logic enc_job_busy;

  logic stage_valid;
  logic [SLOT_ID_W-1:0] stage_slot;
  logic [QUEUE_W-1:0] stage_queue;
  logic [ROB_W-1:0] stage_rob;
  logic [STATUS_W-1:0] stage_status;
  logic [1:0] stage_engine;
  logic [RING_IDX_W-1:0] stage_index;
  logic stage_encode;

  logic build_valid;
  logic build_job;
  logic build_enc_job;
  logic [QUEUE_W-1:0] build_queue;
  logic [ROB_W-1:0] build_rob;
  logic [1:0] build_engine;
  logic [RING_IDX_W-1:0] build_index;
  logic build_encode;
  alf_job_t built_job;

  // A job being built holds its output register
  assign job_busy = job_valid || build_job;
  assign enc_job_busy = enc_job_valid || build_enc_job;

  // Heads that may leave this cycle
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_encode[q] = head_harq[q].encode;
      if (!head_good[q]) go[q] = !fail_valid;
      else if (head_encode[q]) go[q] = !enc_job_busy && enc_job_ready;
      else go[q] = !job_busy && (|eng_eligible) && !head_hazard[q];
      go[q] = go[q] && enable[q] && head_valid[q] && room[q];
    end
    queue = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (go[q]) queue = QUEUE_W'(q);
    end

    // An engine with no job first, lowest index first
    engine = '0;
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (eng_eligible[e]) engine = 2'(e);
    end
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (eng_idle[e]) engine = 2'(e);
    end

    // The stage blocks the next cycle, so every count it changed is seen
    fire = (|go) && !stage_valid;
  end

  always_comb begin
    pop_valid = fire;
    pop_queue = queue;
    alloc_valid = fire;
    alloc_queue = queue;
    alloc_external = head_good[queue];
    assign_valid = fire && head_good[queue] && !head_encode[queue];
    assign_engine = engine;
    assign_entry = {queue, rob_tail[queue]};
    assign_bound = head_bound[queue];
  end

  // Register the chosen slot. Both RAMs are read from this register in the next cycle, so that
  // head_slot and fire drive no macro pin.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_slot <= '0;
      stage_queue <= '0;
      stage_rob <= '0;
      stage_status <= '0;
      stage_engine <= '0;
      stage_index <= '0;
      stage_encode <= 1'b0;
    end else begin
      stage_valid <= fire;
      if (fire) begin
        stage_slot <= {queue, head_slot[queue]};
        stage_queue <= queue;
        stage_rob <= rob_tail[queue];
        stage_status <= head_status[queue];
        stage_engine <= engine;
        stage_index <= head_index[queue];
        stage_encode <= head_encode[queue];
      end
    end
  end

  assign read_valid = stage_valid;
  assign read_slot  = stage_slot;

  // STORE job for the hazard table, taken from the stage so that fire reaches no table register
  always_comb begin
    store_valid = stage_valid && (stage_status == ST_OK) && !stage_encode && pop_store;
    store_entry = {stage_queue, stage_rob};
    store_dst   = pop_dst;
  end

  // Build stage, in the cycle after the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_valid <= 1'b0;
      build_job <= 1'b0;
      build_enc_job <= 1'b0;
      build_queue <= '0;
      build_rob <= '0;
      build_engine <= '0;
      build_index <= '0;
      build_encode <= 1'b0;
    end else begin
      build_valid <= stage_valid;
      build_job <= stage_valid && (stage_status == ST_OK) && !stage_encode;
      build_enc_job <= stage_valid && (stage_status == ST_OK) && stage_encode;
      if (stage_valid) begin
        build_queue <= stage_queue;
        build_rob <= stage_rob;
        build_engine <= stage_engine;
        build_index <= stage_index;
        build_encode <= stage_encode;
      end
    end
  end

  // Reorder entry fields
  always_comb begin
    entry_valid = build_valid;
    entry_id = {build_queue, build_rob};
    entry.tag = pop_desc.tag;
    entry.k = pop_desc.k;
    entry.desc_index = build_index;
    entry.encode = build_encode;
  end

  // Job fields from the descriptor store and the snapshot
  always_comb begin
    built_job = '0;
    built_job.qid = build_queue;
    built_job.rob_idx = build_rob;
    built_job.desc_index = build_index;
    built_job.tag = pop_desc.tag;
    built_job.engine = build_encode ? 2'd0 : build_engine;
    built_job.pset = pop_desc.pset;
    built_job.k = K_W'(pop_desc.k);
    built_job.code = snap_rdata.code;
    built_job.windows = snap_rdata.windows;
    built_job.win_steps = snap_rdata.win_steps;
    built_job.max_iter = pop_desc.max_iter;
    built_job.et_en = pop_desc.et_en;
    built_job.llr_scale = pop_desc.llr_scale;
    built_job.rate = snap_rdata.rate;
    built_job.p = snap_rdata.p;
    built_job.s = snap_rdata.s;
    built_job.ext_scale = snap_rdata.ext_scale;
    built_job.crc_poly = snap_rdata.crc_poly;
    built_job.crc_len = snap_rdata.crc_len;
    built_job.out_addr = pop_desc.out_addr;
    built_job.harq_combine = pop_desc.harq_combine;
    built_job.harq_store = pop_desc.harq_store;
    built_job.harq_fmt = pop_desc.harq_fmt;
    built_job.harq_src_addr = pop_desc.harq_src_addr;
    built_job.harq_dst_addr = pop_desc.harq_dst_addr;
  end

  // Job and failure registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
      job <= '0;
      enc_job_valid <= 1'b0;
      enc_job <= '0;
      fail_valid <= 1'b0;
      fail_report <= '0;
    end else begin
      if (build_job) begin
        job_valid <= 1'b1;
        job <= built_job;
      end else if (job_ready) begin
        job_valid <= 1'b0;
      end

      if (build_enc_job) begin
        enc_job_valid <= 1'b1;
        enc_job <= built_job;
      end else if (enc_job_ready) begin
        enc_job_valid <= 1'b0;
      end

      if (stage_valid && (stage_status != ST_OK)) begin
        fail_valid <= 1'b1;
        fail_report <= '0;
        fail_report.qid <= stage_queue;
        fail_report.rob_idx <= stage_rob;
        fail_report.status <= stage_status;
      end else if (fail_ready) begin
        fail_valid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_valid && !job_ready |=> job_valid && $stable(
      job
  ));
  a_enc_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enc_job_valid && !enc_job_ready |=> enc_job_valid && $stable(
      enc_job
  ));
  a_job_free_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) build_job |-> !job_valid);
  a_enc_job_free_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) build_enc_job |-> !enc_job_valid);
  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |=> !read_valid);
  a_fail_free_at_load :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid && (stage_status != ST_OK) |-> !fail_valid);
  a_engine_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
                   assign_valid |-> eng_eligible[32'(assign_engine)]);
  a_strict_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fire |-> ((go & ((NUM_QUEUES'(1) << queue) - NUM_QUEUES'(1))) == '0));
  a_job_format :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_valid |-> (!job.harq_fmt || job.harq_store) && !job.harq_src_fmt);
  a_enc_job_format :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enc_job_valid |-> !enc_job.harq_fmt && !enc_job.harq_src_fmt);
`endif

endmodule
