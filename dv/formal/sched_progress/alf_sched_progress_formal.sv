// Scheduler progress proof harness

module alf_sched_progress_formal
  import alf_pkg::*;
  import alf_sched_pkg::*;
#(
    parameter int NUM_REP = 7
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic              [NUM_QUEUES-1:0][AXI_ADDR_W-1:0] cq_base,
    input logic              [NUM_QUEUES-1:0][           3:0] cq_log2,
    input logic              [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_cons,
    input logic                                               alloc_valid,
    input logic              [   QUEUE_W-1:0]                 alloc_queue,
    input logic                                               alloc_external,
    input logic                                               entry_valid,
    input logic              [ENTRY_ID_W-1:0]                 entry_id,
    input alf_sched_entry_t                                   entry,
    input logic                                               result_valid,
    input logic                                               result_external,
    input logic              [ENTRY_ID_W-1:0]                 result_entry,
    input alf_sched_result_t                                  result,
    input logic                                               wr_req_ready,
    input logic                                               wr_dat_ready,
    input logic                                               wr_rsp_valid,
    input alf_mem_wr_rsp_t                                    wr_rsp,

    input logic        [NUM_REP-1:0] rep_valid,
    input alf_report_t               rep        [NUM_REP],
    input logic                      fail_valid,
    input alf_report_t               fail_report
);

  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_prod;
  logic [NUM_QUEUES-1:0] busy;
  logic [NUM_QUEUES-1:0] room;
  logic [NUM_QUEUES-1:0][ROB_W-1:0] rob_tail;
  logic wr_req_valid;
  alf_mem_req_t wr_req;
  logic wr_dat_valid;
  alf_mem_wr_dat_t wr_dat;
  logic wr_rsp_ready;
  logic cpl_event_valid;
  alf_cpl_event_t cpl_event;

  logic [NUM_REP-1:0] rep_ready;
  logic fail_ready;
  logic report_valid;
  logic report_external;
  logic [ENTRY_ID_W-1:0] report_entry;
  alf_sched_result_t report_result;
  logic release_valid;
  logic [1:0] release_engine;
  logic [ENTRY_ID_W-1:0] release_entry;

  alf_sched_cpl u_cpl (
      .clk            (clk),
      .rst_n          (rst_n),
      .cq_base        (cq_base),
      .cq_log2        (cq_log2),
      .cq_cons        (cq_cons),
      .cq_prod        (cq_prod),
      .busy           (busy),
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
      .result_valid   (report_valid),
      .result_external(report_external),
      .result_entry   (report_entry),
      .result         (report_result),
      .release_valid  (release_valid),
      .release_engine (release_engine),
      .release_entry  (release_entry)
  );

  // Start in reset
  logic init_done = 1'b0;

  always_ff @(posedge clk) init_done <= 1'b1;

  always_comb begin
    if (!init_done) assume (!rst_n);
  end

  alf_sched_progress_props #(
      .NUM_REP(NUM_REP)
  ) u_props (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready_head     (u_cpl.ready_head),
      .pick           (u_cpl.pick),
      .pick_queue     (u_cpl.pick_queue),
      .next_queue     (u_cpl.next_queue),
      .write_valid    (u_cpl.write_valid),
      .record_in_ready(u_cpl.record_in_ready),
      .wr_req_valid   (wr_req_valid),
      .wr_req_ready   (wr_req_ready),
      .wr_dat_valid   (wr_dat_valid),
      .wr_dat_ready   (wr_dat_ready),
      .rep_valid      (rep_valid),
      .rep_ready      (rep_ready),
      .fail_valid     (fail_valid),
      .fail_ready     (fail_ready),
      .report_enable  (u_report.enable_ready),
      .next_source    (u_report.next_source)
  );

endmodule
