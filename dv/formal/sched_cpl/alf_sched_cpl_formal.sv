// Completion unit proof harness

module alf_sched_cpl_formal
  import alf_pkg::*;
  import alf_sched_pkg::*;
#(
    parameter bit CHECK_RING = 1'b1
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic              [NUM_QUEUES-1:0][AXI_ADDR_W-1:0] cq_base,
    input logic              [NUM_QUEUES-1:0][           3:0] cq_log2,
    input logic              [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_cons,
    input logic                                               alloc_valid,
    input logic              [   QUEUE_W-1:0]                 alloc_queue,
    input logic                                               alloc_external,
    input alf_sched_entry_t                                   entry,
    input logic                                               result_valid,
    input logic                                               result_external,
    input logic              [ENTRY_ID_W-1:0]                 result_entry,
    input alf_sched_result_t                                  result,
    input logic                                               wr_req_ready,
    input logic                                               wr_dat_ready,
    input logic                                               wr_rsp_valid,
    input alf_mem_wr_rsp_t                                    wr_rsp
);

  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_prod;
  logic [NUM_QUEUES-1:0] busy;
  logic [NUM_QUEUES-1:0] room;
  logic [NUM_QUEUES-1:0][ROB_W-1:0] rob_tail;
  logic entry_valid;
  logic [ENTRY_ID_W-1:0] entry_id;
  logic wr_req_valid;
  alf_mem_req_t wr_req;
  logic wr_dat_valid;
  alf_mem_wr_dat_t wr_dat;
  logic wr_rsp_ready;
  logic cpl_event_valid;
  alf_cpl_event_t cpl_event;

  alf_sched_cpl u_dut (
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

  // Start in reset
  logic init_done = 1'b0;

  always_ff @(posedge clk) init_done <= 1'b1;

  always_comb begin
    if (!init_done) assume (!rst_n);
  end

  // Hold the ring configuration and let software consume only written records
  logic [NUM_QUEUES-1:0][3:0] last_log2;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] last_cons;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] last_prod;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] mask;
  logic alloc_last;
  logic [ENTRY_ID_W-1:0] alloc_last_entry;
  logic [4:0] writes_open;

  always_ff @(posedge clk) begin
    last_log2 <= cq_log2;
    last_cons <= cq_cons;
    last_prod <= cq_prod;
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      mask[q] = ring_mask(cq_log2[q]);
      if (CHECK_RING && !rst_n) assume (cq_cons[q] == '0);
      if (CHECK_RING && init_done && rst_n) begin
        assume (cq_log2[q] == last_log2[q]);
        assume (((cq_cons[q] - last_cons[q]) & mask[q]) <= ((last_prod[q] - last_cons[q]) & mask[q]));
      end
    end
  end

  // Dispatch reserves with room only and never in two cycles in a row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_last <= 1'b0;
      alloc_last_entry <= '0;
    end else begin
      alloc_last <= alloc_valid;
      alloc_last_entry <= {alloc_queue, rob_tail[alloc_queue]};
    end
  end

  assign entry_valid = alloc_last;
  assign entry_id = alloc_last_entry;

  always_comb begin
    if (rst_n && alloc_valid) assume (room[alloc_queue] && !u_props.alloc_last);
  end

  // One report per job, of the kind it was dispatched as
  always_comb begin
    if (rst_n && result_valid) begin
      assume (u_dut.entry_in_use[result_entry] && !u_dut.entry_done[result_entry]);
      assume (u_dut.entry_external[result_entry] == result_external);
      assume (!(entry_valid && entry_id == result_entry));
    end
  end

  // Write responses only for accepted record writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writes_open <= '0;
    else
      writes_open <= writes_open + 5'(wr_req_valid && wr_req_ready) -
          5'(wr_rsp_valid && wr_rsp_ready);
  end

  always_comb begin
    if (rst_n && wr_rsp_valid) assume (writes_open != '0);
  end

  always_comb begin
    if (rst_n) begin
      a_writes_open : assert (32'(writes_open) + 32'(wr_req_valid) == 32'(u_dut.record_count));
    end
  end

  alf_sched_cpl_props #(
      .CHECK_RING(CHECK_RING)
  ) u_props (
      .clk            (clk),
      .rst_n          (rst_n),
      .cq_cons        (cq_cons),
      .cq_prod        (cq_prod),
      .room           (room),
      .rob_tail       (rob_tail),
      .alloc_valid    (alloc_valid),
      .alloc_queue    (alloc_queue),
      .wr_req_valid   (wr_req_valid),
      .wr_dat_valid   (wr_dat_valid),
      .cpl_event_valid(cpl_event_valid),
      .cpl_event      (cpl_event),
      .entry_in_use   (u_dut.entry_in_use),
      .entry_done     (u_dut.entry_done),
      .entry_sent     (u_dut.entry_sent),
      .issue_ptr      (u_dut.issue_ptr),
      .release_ptr    (u_dut.release_ptr),
      .inflight       (u_dut.inflight),
      .cq_write_idx   (u_dut.cq_write_idx),
      .cq_mask        (u_dut.cq_mask),
      .pick           (u_dut.pick),
      .pick_queue     (u_dut.pick_queue),
      .pick_entry     (u_dut.pick_entry),
      .write_valid    (u_dut.write_valid),
      .write_queue    (u_dut.write_queue),
      .write_rob      (u_dut.write_rob),
      .response       (u_dut.response),
      .record_head    (u_dut.record_head),
      .record_slots   (u_dut.u_records.slots),
      .record_rd_ptr  (u_dut.u_records.rd_ptr),
      .record_wr_ptr  (u_dut.u_records.wr_ptr),
      .record_count   (u_dut.record_count)
  );

endmodule
