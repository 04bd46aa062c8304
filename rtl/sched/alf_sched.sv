// Job scheduler and descriptor checker

module alf_sched
  import alf_pkg::*;
  import alf_sched_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    parameter int NUM_REP = 7,
    parameter type mem_req_t = alf_mem_req_t,
    parameter type mem_rd_rsp_t = alf_mem_rd_rsp_t,
    parameter type mem_wr_dat_t = alf_mem_wr_dat_t,
    parameter type mem_wr_rsp_t = alf_mem_wr_rsp_t,
    localparam int NUM_ENGINES = int'(CFG.num_engines)
) (
    input  logic                  clk,
    // Assertions use rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  alf_queue_cfg_t        qcfg           [NUM_QUEUES],
    output alf_queue_sts_t        qsts           [NUM_QUEUES],
    input  alf_pset_t             psets          [ NUM_PSETS],
    input  logic           [15:0] lead_time,
    output logic                  cpl_event_valid,
    output alf_cpl_event_t        cpl_event,

    output logic        rd_req_valid,
    input  logic        rd_req_ready,
    output mem_req_t    rd_req,
    input  logic        rd_rsp_valid,
    output logic        rd_rsp_ready,
    input  mem_rd_rsp_t rd_rsp,
    output logic        wr_req_valid,
    input  logic        wr_req_ready,
    output mem_req_t    wr_req,
    output logic        wr_dat_valid,
    input  logic        wr_dat_ready,
    output mem_wr_dat_t wr_dat,
    input  logic        wr_rsp_valid,
    output logic        wr_rsp_ready,
    input  mem_wr_rsp_t wr_rsp,

    output logic                                      job_valid,
    input  logic                                      job_ready,
    output alf_job_t                                  job,
    output logic                                      enc_job_valid,
    input  logic                                      enc_job_ready,
    output alf_job_t                                  enc_job,
    input  logic        [    NUM_REP-1:0]             rep_valid,
    output logic        [    NUM_REP-1:0]             rep_ready,
    input  alf_report_t                               rep          [NUM_REP],
    input  logic        [NUM_ENGINES-1:0]             eng_start,
    input  logic        [NUM_ENGINES-1:0]             eng_done,
    input  logic        [NUM_ENGINES-1:0][TIME_W+3:0] eng_remaining
);

  logic [NUM_QUEUES-1:0] enable;
  logic [NUM_QUEUES-1:0][AXI_ADDR_W-1:0] dq_base;
  logic [NUM_QUEUES-1:0][3:0] dq_log2;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] dq_prod;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] dq_cons;
  logic [NUM_QUEUES-1:0][AXI_ADDR_W-1:0] cq_base;
  logic [NUM_QUEUES-1:0][3:0] cq_log2;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_cons;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_prod;
  logic [NUM_QUEUES-1:0] fetch_busy;
  logic [NUM_QUEUES-1:0] cpl_busy;

  logic [NUM_QUEUES-1:0] cand_valid;
  alf_sched_slot_t cand[NUM_QUEUES];
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] cand_slot;
  logic take_valid;
  logic [QUEUE_W-1:0] take_queue;
  logic done_valid;
  logic [SLOT_ID_W-1:0] done_slot;
  logic [STATUS_W-1:0] done_status;
  logic [BOUND_W-1:0] done_bound;

  logic [NUM_QUEUES-1:0] head_valid;
  logic [NUM_QUEUES-1:0] head_good;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] head_slot;
  logic [NUM_QUEUES-1:0][STATUS_W-1:0] head_status;
  logic [NUM_QUEUES-1:0][BOUND_W-1:0] head_bound;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] head_index;
  alf_sched_harq_t head_harq[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] head_hazard;
  logic pop_valid;
  logic [QUEUE_W-1:0] pop_queue;
  alf_sched_desc_t pop_desc;
  logic pop_store;
  logic [AXI_ADDR_W-1:HARQ_ADDR_LSB] pop_dst;
  logic read_valid;
  logic [SLOT_ID_W-1:0] read_slot;
  alf_sched_snap_t snap_rdata;

  logic [NUM_QUEUES-1:0] room;
  logic [NUM_QUEUES-1:0][ROB_W-1:0] rob_tail;
  logic alloc_valid;
  logic [QUEUE_W-1:0] alloc_queue;
  logic alloc_external;
  logic entry_valid;
  logic [ENTRY_ID_W-1:0] entry_id;
  alf_sched_entry_t entry;
  logic fail_valid;
  logic fail_ready;
  alf_report_t fail_report;
  logic result_valid;
  logic result_external;
  logic [ENTRY_ID_W-1:0] result_entry;
  alf_sched_result_t result;

  logic [NUM_ENGINES-1:0] eng_idle;
  logic [NUM_ENGINES-1:0] eng_eligible;
  logic assign_valid;
  logic [1:0] assign_engine;
  logic [ENTRY_ID_W-1:0] assign_entry;
  logic [BOUND_W-1:0] assign_bound;
  logic store_valid;
  logic [ENTRY_ID_W-1:0] store_entry;
  logic [AXI_ADDR_W-1:HARQ_ADDR_LSB] store_dst;
  logic release_valid;
  logic [1:0] release_engine;
  logic [ENTRY_ID_W-1:0] release_entry;

  // Queue configuration fields
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      enable[q] = qcfg[q].enable;
      dq_base[q] = qcfg[q].dq_base;
      dq_log2[q] = qcfg[q].dq_log2;
      dq_prod[q] = qcfg[q].dq_prod;
      cq_base[q] = qcfg[q].cq_base;
      cq_log2[q] = qcfg[q].cq_log2;
      cq_cons[q] = qcfg[q].cq_cons;
      qsts[q].dq_cons = dq_cons[q];
      qsts[q].cq_prod = cq_prod[q];
      qsts[q].busy = fetch_busy[q] || cpl_busy[q];
    end
  end

  // Descriptor reads and prefetch slots
  alf_sched_fetch #(
      .CFG         (CFG),
      .mem_req_t   (mem_req_t),
      .mem_rd_rsp_t(mem_rd_rsp_t)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .dq_base     (dq_base),
      .dq_log2     (dq_log2),
      .dq_prod     (dq_prod),
      .dq_cons     (dq_cons),
      .busy        (fetch_busy),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp      (rd_rsp),
      .cand_valid  (cand_valid),
      .cand        (cand),
      .cand_slot   (cand_slot),
      .take_valid  (take_valid),
      .take_queue  (take_queue),
      .done_valid  (done_valid),
      .done_slot   (done_slot),
      .done_status (done_status),
      .done_bound  (done_bound),
      .head_valid  (head_valid),
      .head_good   (head_good),
      .head_slot   (head_slot),
      .head_status (head_status),
      .head_bound  (head_bound),
      .head_index  (head_index),
      .head_harq   (head_harq),
      .pop_valid   (pop_valid),
      .pop_queue   (pop_queue),
      .desc_re     (read_valid),
      .desc_raddr  (read_slot),
      .pop_desc    (pop_desc),
      .pop_store   (pop_store),
      .pop_dst     (pop_dst)
  );

  // Shared checker
  alf_sched_check #(
      .CFG(CFG)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .psets      (psets),
      .cand_valid (cand_valid),
      .cand       (cand),
      .cand_slot  (cand_slot),
      .take_valid (take_valid),
      .take_queue (take_queue),
      .done_valid (done_valid),
      .done_slot  (done_slot),
      .done_status(done_status),
      .done_bound (done_bound),
      .snap_re    (read_valid),
      .snap_raddr (read_slot),
      .snap_rdata (snap_rdata)
  );

  // Dispatch
  alf_sched_dispatch #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .head_valid    (head_valid),
      .head_good     (head_good),
      .head_slot     (head_slot),
      .head_status   (head_status),
      .head_bound    (head_bound),
      .head_index    (head_index),
      .head_harq     (head_harq),
      .head_hazard   (head_hazard),
      .pop_valid     (pop_valid),
      .pop_queue     (pop_queue),
      .read_valid    (read_valid),
      .read_slot     (read_slot),
      .pop_desc      (pop_desc),
      .pop_store     (pop_store),
      .pop_dst       (pop_dst),
      .snap_rdata    (snap_rdata),
      .room          (room),
      .rob_tail      (rob_tail),
      .alloc_valid   (alloc_valid),
      .alloc_queue   (alloc_queue),
      .alloc_external(alloc_external),
      .entry_valid   (entry_valid),
      .entry_id      (entry_id),
      .entry         (entry),
      .fail_valid    (fail_valid),
      .fail_ready    (fail_ready),
      .fail_report   (fail_report),
      .eng_idle      (eng_idle),
      .eng_eligible  (eng_eligible),
      .assign_valid  (assign_valid),
      .assign_engine (assign_engine),
      .assign_entry  (assign_entry),
      .assign_bound  (assign_bound),
      .store_valid   (store_valid),
      .store_entry   (store_entry),
      .store_dst     (store_dst),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .enc_job_valid (enc_job_valid),
      .enc_job_ready (enc_job_ready),
      .enc_job       (enc_job)
  );

  // HARQ buffers in flight
  alf_sched_hazard u_hazard (
      .clk          (clk),
      .rst_n        (rst_n),
      .head_valid   (head_valid),
      .head_harq    (head_harq),
      .head_hazard  (head_hazard),
      .pop_valid    (pop_valid),
      .pop_queue    (pop_queue),
      .take_valid   (assign_valid),
      .take_queue   (pop_queue),
      .add_valid    (store_valid),
      .add_entry    (store_entry),
      .add_dst      (store_dst),
      .release_valid(result_valid && result_external),
      .release_entry(result_entry)
  );

  // Engine assignments
  alf_sched_engines #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_engines (
      .clk           (clk),
      .rst_n         (rst_n),
      .lead_time     (lead_time),
      .eng_start     (eng_start),
      .eng_done      (eng_done),
      .eng_remaining (eng_remaining),
      .assign_valid  (assign_valid),
      .assign_engine (assign_engine),
      .assign_entry  (assign_entry),
      .assign_bound  (assign_bound),
      .release_valid (release_valid),
      .release_engine(release_engine),
      .release_entry (release_entry),
      .eng_idle      (eng_idle),
      .eng_eligible  (eng_eligible)
  );

  // Reports
  alf_sched_report #(
      .NUM_REP(NUM_REP)
  ) u_report (
      .clk            (clk),
      .rst_n          (rst_n),
      .rep_valid      (rep_valid),
      .rep_ready      (rep_ready),
      .rep            (rep),
      .fail_valid     (fail_valid),
      .fail_ready     (fail_ready),
      .fail_report    (fail_report),
      .result_valid   (result_valid),
      .result_external(result_external),
      .result_entry   (result_entry),
      .result         (result),
      .release_valid  (release_valid),
      .release_engine (release_engine),
      .release_entry  (release_entry)
  );

  // Reorder buffers and completions
  alf_sched_cpl #(
      .mem_req_t   (mem_req_t),
      .mem_wr_dat_t(mem_wr_dat_t),
      .mem_wr_rsp_t(mem_wr_rsp_t)
  ) u_cpl (
      .clk            (clk),
      .rst_n          (rst_n),
      .cq_base        (cq_base),
      .cq_log2        (cq_log2),
      .cq_cons        (cq_cons),
      .cq_prod        (cq_prod),
      .busy           (cpl_busy),
      .room           (room),
      .rob_tail       (rob_tail),
      .alloc_valid    (alloc_valid),
      .alloc_queue    (alloc_queue),
      .alloc_external (alloc_external),
      .entry_valid    (entry_valid),
      .entry_id       (entry_id),
      .entry          (entry),
      .result_valid   (result_valid),
      .result_external(result_external),
      .result_entry   (result_entry),
      .result         (result),
      .wr_req_valid   (wr_req_valid),
      .wr_req_ready   (wr_req_ready),
      .wr_req         (wr_req),
      .wr_dat_valid   (wr_dat_valid),
      .wr_dat_ready   (wr_dat_ready),
      .wr_dat         (wr_dat),
      .wr_rsp_valid   (wr_rsp_valid),
      .wr_rsp_ready   (wr_rsp_ready),
      .wr_rsp         (wr_rsp),
      .cpl_event_valid(cpl_event_valid),
      .cpl_event      (cpl_event)
  );

`ifndef SYNTHESIS
  a_engines_supported :
  assert property (@(posedge clk) NUM_ENGINES >= 1 && NUM_ENGINES <= 4);
  a_reporters :
  assert property (@(posedge clk) NUM_REP == NUM_ENGINES + 3);
`endif

endmodule
