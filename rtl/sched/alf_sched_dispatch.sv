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

    input  logic            [NUM_QUEUES-1:0]                 head_valid,
    input  logic            [NUM_QUEUES-1:0][    SLOT_W-1:0] head_slot,
    input  logic            [NUM_QUEUES-1:0][  STATUS_W-1:0] head_status,
    input  logic            [NUM_QUEUES-1:0][   BOUND_W-1:0] head_bound,
    input  logic            [NUM_QUEUES-1:0][RING_IDX_W-1:0] head_index,
    output logic                                             pop_valid,
    output logic            [   QUEUE_W-1:0]                 pop_queue,
    input  alf_sched_desc_t                                  pop_desc,
    output logic                                             snap_re,
    output logic            [ SLOT_ID_W-1:0]                 snap_raddr,
    input  alf_sched_snap_t                                  snap_rdata,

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

    output logic     job_valid,
    input  logic     job_ready,
    output alf_job_t job
);

  logic [NUM_QUEUES-1:0] head_good;
  logic [NUM_QUEUES-1:0] go;
  logic [QUEUE_W-1:0] queue;
  logic [1:0] engine;
  logic fire;

  logic stage_valid;
  logic [QUEUE_W-1:0] stage_queue;
  logic [ROB_W-1:0] stage_rob;
  logic [STATUS_W-1:0] stage_status;
  logic [1:0] stage_engine;
  logic [RING_IDX_W-1:0] stage_index;

  // Heads that may leave this cycle
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_good[q] = (head_status[q] == ST_OK);
      go[q] = enable[q] && head_valid[q] && room[q] &&
          (head_good[q] ? (!job_valid && (|eng_eligible)) : !fail_valid);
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
    snap_re = fire;
    snap_raddr = {queue, head_slot[queue]};
    alloc_valid = fire;
    alloc_queue = queue;
    alloc_external = head_good[queue];
    assign_valid = fire && head_good[queue];
    assign_engine = engine;
    assign_entry = {queue, rob_tail[queue]};
    assign_bound = head_bound[queue];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_queue <= '0;
      stage_rob <= '0;
      stage_status <= '0;
      stage_engine <= '0;
      stage_index <= '0;
    end else begin
      stage_valid <= fire;
      if (fire) begin
        stage_queue <= queue;
        stage_rob <= rob_tail[queue];
        stage_status <= head_status[queue];
        stage_engine <= engine;
        stage_index <= head_index[queue];
      end
    end
  end

  // Reorder entry fields
  always_comb begin
    entry_valid = stage_valid;
    entry_id = {stage_queue, stage_rob};
    entry.tag = pop_desc.tag;
    entry.k = pop_desc.k;
    entry.desc_index = stage_index;
  end

  // Job and failure registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
      job <= '0;
      fail_valid <= 1'b0;
      fail_report <= '0;
    end else begin
      if (stage_valid && (stage_status == ST_OK)) begin
        job_valid <= 1'b1;
        job.qid <= stage_queue;
        job.rob_idx <= stage_rob;
        job.desc_index <= stage_index;
        job.tag <= pop_desc.tag;
        job.engine <= stage_engine;
        job.k <= K_W'(pop_desc.k);
        job.max_iter <= pop_desc.max_iter;
        job.et_en <= pop_desc.et_en;
        job.llr_scale <= pop_desc.llr_scale;
        job.rate <= snap_rdata.rate;
        job.p <= snap_rdata.p;
        job.s <= snap_rdata.s;
        job.ext_scale <= snap_rdata.ext_scale;
        job.crc_poly <= snap_rdata.crc_poly;
        job.crc_len <= snap_rdata.crc_len;
        job.out_addr <= pop_desc.out_addr;
        job.harq_combine <= pop_desc.harq_combine;
        job.harq_store <= pop_desc.harq_store;
        job.harq_src_addr <= pop_desc.harq_src_addr;
        job.harq_dst_addr <= pop_desc.harq_dst_addr;
        job.pset <= pop_desc.pset;
        job.harq_count <= '0;
        job.clip_count <= '0;
        job.nonzero_count <= '0;
      end else if (job_ready) begin
        job_valid <= 1'b0;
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
  a_job_free_at_load :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid && (stage_status == ST_OK) |-> !job_valid);
  a_fail_free_at_load :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid && (stage_status != ST_OK) |-> !fail_valid);
  a_engine_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
                   assign_valid |-> eng_eligible[32'(assign_engine)]);
  a_strict_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fire |-> ((go & ((NUM_QUEUES'(1) << queue) - NUM_QUEUES'(1))) == '0));
`endif

endmodule
