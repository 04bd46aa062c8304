// Reorder buffers and completion writer

module alf_sched_cpl
  import alf_pkg::*;
  import alf_sched_pkg::*;
#(
    parameter type mem_req_t = alf_mem_req_t,
    parameter type mem_wr_dat_t = alf_mem_wr_dat_t,
    parameter type mem_wr_rsp_t = alf_mem_wr_rsp_t
) (
    input  logic                                  clk,
    // Assertions use rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic [NUM_QUEUES-1:0][AXI_ADDR_W-1:0] cq_base,
    input  logic [NUM_QUEUES-1:0][           3:0] cq_log2,
    input  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_cons,
    output logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_prod,
    output logic [NUM_QUEUES-1:0]                 busy,

    output logic              [NUM_QUEUES-1:0]            room,
    output logic              [NUM_QUEUES-1:0][ROB_W-1:0] rob_tail,
    input  logic                                          alloc_valid,
    input  logic              [   QUEUE_W-1:0]            alloc_queue,
    input  logic                                          alloc_external,
    input  logic                                          entry_valid,
    input  logic              [ENTRY_ID_W-1:0]            entry_id,
    input  alf_sched_entry_t                              entry,
    input  logic                                          result_valid,
    input  logic                                          result_external,
    input  logic              [ENTRY_ID_W-1:0]            result_entry,
    input  alf_sched_result_t                             result,

    output logic        wr_req_valid,
    input  logic        wr_req_ready,
    output mem_req_t    wr_req,
    output logic        wr_dat_valid,
    input  logic        wr_dat_ready,
    output mem_wr_dat_t wr_dat,
    input  logic        wr_rsp_valid,
    output logic        wr_rsp_ready,
    input  mem_wr_rsp_t wr_rsp,

    output logic           cpl_event_valid,
    output alf_cpl_event_t cpl_event
);

  localparam int INFLIGHT_W = ROB_W + 1;
  localparam int RECORDS = 8;
  localparam int OCC_W = RING_IDX_W + 1;

  logic [NUM_ENTRIES-1:0] entry_in_use;
  logic [NUM_ENTRIES-1:0] entry_done;
  logic [NUM_ENTRIES-1:0] entry_sent;
  logic [NUM_ENTRIES-1:0] entry_external;

  logic [NUM_QUEUES-1:0][ROB_W-1:0] issue_ptr;
  logic [NUM_QUEUES-1:0][ROB_W-1:0] release_ptr;
  logic [NUM_QUEUES-1:0][INFLIGHT_W-1:0] inflight;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_write_idx;
  logic [NUM_QUEUES-1:0][AXI_ADDR_W-1:0] cq_addr;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] cq_mask;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] occupancy;

  logic [NUM_QUEUES-1:0] ready_head;
  logic [QUEUE_W-1:0] next_queue;
  logic [QUEUE_W-1:0] pick_queue;
  logic pick;
  logic [ENTRY_ID_W-1:0] pick_entry;

  logic write_valid;
  logic [QUEUE_W-1:0] write_queue;
  logic [ROB_W-1:0] write_rob;
  logic [AXI_ADDR_W-1:0] write_addr;
  logic [$bits(alf_sched_entry_t)-1:0] entry_word;
  logic [$bits(alf_sched_result_t)-1:0] result_word;
  alf_sched_entry_t read_entry;
  alf_sched_result_t read_result;
  alf_cpl_t record;

  logic record_in_ready;
  logic record_out_valid;
  alf_sched_record_t record_push;
  alf_sched_record_t record_head;
  logic [$clog2(RECORDS+1)-1:0] record_count;
  logic response;
  logic enable_ready;

  logic [ENTRY_ID_W-1:0] release_entry;
  logic [ENTRY_ID_W-1:0] alloc_entry;

  // Ring masks, occupancy and record addresses
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cq_mask[q]   = ring_mask(cq_log2[q]);
      occupancy[q] = (cq_prod[q] - cq_cons[q]) & cq_mask[q];
    end
  end

  // Room for one more job, one cycle behind the counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room <= '0;
      cq_addr <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        room[q] <= (inflight[q] < INFLIGHT_W'(ROB_DEPTH)) &&
            ((OCC_W'(occupancy[q]) + OCC_W'(inflight[q])) < OCC_W'(cq_mask[q]));
        cq_addr[q] <= cq_base[q] + AXI_ADDR_W'({cq_write_idx[q] & cq_mask[q], 6'b0});
      end
    end
  end

  // Pick a queue whose oldest unwritten entry is done
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ready_head[q] = entry_in_use[{QUEUE_W'(q), issue_ptr[q]}] &&
          entry_done[{QUEUE_W'(q), issue_ptr[q]}] && !entry_sent[{QUEUE_W'(q), issue_ptr[q]}];
    end
    pick_queue = next_queue;
    for (int step = NUM_QUEUES - 1; step >= 0; step--) begin
      if (ready_head[next_queue+QUEUE_W'(step)]) pick_queue = next_queue + QUEUE_W'(step);
    end
    pick = (|ready_head) && !write_valid && !wr_req_valid && !wr_dat_valid && record_in_ready;
    pick_entry = {pick_queue, issue_ptr[pick_queue]};
  end

  // Entry fields from dispatch and from reports
  alf_ram_1r1w #(
      .WIDTH($bits(alf_sched_entry_t)),
      .DEPTH(NUM_ENTRIES)
  ) u_entry_ram (
      .clk  (clk),
      .re   (pick),
      .raddr(pick_entry),
      .rdata(entry_word),
      .we   (entry_valid),
      .waddr(entry_id),
      .wdata(entry)
  );

  alf_ram_1r1w #(
      .WIDTH($bits(alf_sched_result_t)),
      .DEPTH(NUM_ENTRIES)
  ) u_result_ram (
      .clk  (clk),
      .re   (pick),
      .raddr(pick_entry),
      .rdata(result_word),
      .we   (result_valid),
      .waddr(result_entry),
      .wdata(result)
  );

  assign read_entry  = alf_sched_entry_t'(entry_word);
  assign read_result = alf_sched_result_t'(result_word);

  // Build the record, with no counts for an encode job
  always_comb begin
    record = '0;
    record.tag = read_entry.tag;
    record.status = read_result.status;
    record.qid = write_queue;
    record.desc_index = read_entry.desc_index;
    record.k = read_entry.k;
    if (!read_entry.encode) begin
      record.iterations = read_result.iterations;
      record.clip_count = read_result.clip_count;
      record.nonzero_count = read_result.nonzero_count;
    end
    record_push.qid = write_queue;
    record_push.rob_idx = write_rob;
    record_push.encode = read_entry.encode;
    record_push.status = read_result.status;
    record_push.clip_count = record.clip_count;
  end

  // Record write request and data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_queue <= '0;
      write_rob <= '0;
      write_addr <= '0;
      wr_req_valid <= 1'b0;
      wr_req <= '0;
      wr_dat_valid <= 1'b0;
      wr_dat <= '0;
    end else begin
      write_valid <= pick;
      if (pick) begin
        write_queue <= pick_queue;
        write_rob   <= issue_ptr[pick_queue];
        write_addr  <= cq_addr[pick_queue];
      end
      if (write_valid) begin
        wr_req_valid <= 1'b1;
        wr_req.addr  <= write_addr;
        wr_req.beats <= MAX_BEATS_W'(1);
        wr_dat_valid <= 1'b1;
        wr_dat.data  <= AXI_DATA_W'(record);
        wr_dat.strb  <= '1;
        wr_dat.last  <= 1'b1;
      end else begin
        if (wr_req_ready) wr_req_valid <= 1'b0;
        if (wr_dat_ready) wr_dat_valid <= 1'b0;
      end
    end
  end

  // Records waiting for their write response
  alf_fifo #(
      .T    (alf_sched_record_t),
      .DEPTH(RECORDS)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_valid),
      .in_ready (record_in_ready),
      .in_data  (record_push),
      .out_valid(record_out_valid),
      .out_ready(response),
      .out_data (record_head),
      .count    (record_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable_ready <= 1'b0;
    else enable_ready <= 1'b1;
  end

  assign wr_rsp_ready = enable_ready;
  assign response = wr_rsp_valid && wr_rsp_ready;
  assign release_entry = {record_head.qid, release_ptr[record_head.qid]};
  assign alloc_entry = {alloc_queue, rob_tail[alloc_queue]};

  // Publish on the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_event_valid <= 1'b0;
      cpl_event <= '0;
    end else begin
      cpl_event_valid <= response;
      if (response) begin
        cpl_event.qid <= record_head.qid;
        cpl_event.encode <= record_head.encode;
        cpl_event.status <= wr_rsp.err ? ST_BUS_ERROR : record_head.status;
        cpl_event.clip_count <= wr_rsp.err ? '0 : record_head.clip_count;
      end
    end
  end

  // Reorder state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_in_use <= '0;
      entry_done <= '0;
      entry_sent <= '0;
      entry_external <= '0;
      rob_tail <= '0;
      issue_ptr <= '0;
      release_ptr <= '0;
      inflight <= '0;
      cq_prod <= '0;
      cq_write_idx <= '0;
      next_queue <= '0;
    end else begin
      // Reserve an entry and a slot at dispatch
      if (alloc_valid) begin
        entry_in_use[alloc_entry] <= 1'b1;
        entry_external[alloc_entry] <= alloc_external;
        rob_tail[alloc_queue] <= rob_tail[alloc_queue] + ROB_W'(1);
      end

      // Mark the entry done on its report
      if (result_valid) entry_done[result_entry] <= 1'b1;

      // Send the oldest done entry
      if (pick) begin
        entry_sent[pick_entry] <= 1'b1;
        issue_ptr[pick_queue] <= issue_ptr[pick_queue] + ROB_W'(1);
        cq_write_idx[pick_queue] <= (cq_write_idx[pick_queue] + RING_IDX_W'(1)) &
            cq_mask[pick_queue];
        next_queue <= pick_queue + QUEUE_W'(1);
      end

      // Release entry and slot after the response
      if (response) begin
        entry_in_use[release_entry] <= 1'b0;
        entry_done[release_entry] <= 1'b0;
        entry_sent[release_entry] <= 1'b0;
        entry_external[release_entry] <= 1'b0;
        release_ptr[record_head.qid] <= release_ptr[record_head.qid] + ROB_W'(1);
        cq_prod[record_head.qid] <= (cq_prod[record_head.qid] + RING_IDX_W'(1)) &
            cq_mask[record_head.qid];
      end

      for (int q = 0; q < NUM_QUEUES; q++) begin
        inflight[q] <= inflight[q] + INFLIGHT_W'(alloc_valid && (alloc_queue == QUEUE_W'(q))) -
            INFLIGHT_W'(response && (record_head.qid == QUEUE_W'(q)));
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) busy[q] = (inflight[q] != '0);
  end

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req
  ));
  a_dat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_dat_valid && !wr_dat_ready |=> wr_dat_valid && $stable(
      wr_dat
  ));
  a_rob_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_valid |-> !entry_in_use[alloc_entry] &&
                   (inflight[alloc_queue] < INFLIGHT_W'(ROB_DEPTH)))
  else $error("alf_sched_cpl: reorder buffer of queue %0d overrun", alloc_queue);
  a_one_report_per_job :
  assert property (@(posedge clk) disable iff (!rst_n)
                   result_valid |-> entry_in_use[result_entry] && !entry_done[result_entry] &&
                   (entry_external[result_entry] == result_external))
  else
    $error(
        "alf_sched_cpl: report for entry %0d that is free, done or of another kind", result_entry
    );
  a_entry_live :
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid |-> entry_in_use[entry_id] && !entry_done[entry_id]);
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wr_rsp_valid |-> record_out_valid)
  else $error("alf_sched_cpl: write response without an outstanding record");
  a_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   response |-> (record_head.rob_idx == release_ptr[record_head.qid]) &&
                   entry_sent[release_entry] && entry_done[release_entry])
  else $error("alf_sched_cpl: completion of queue %0d out of ring order", record_head.qid);
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick |-> ((cq_write_idx[pick_queue] - cq_cons[pick_queue]) &
                   cq_mask[pick_queue]) < cq_mask[pick_queue])
  else $error("alf_sched_cpl: record of queue %0d would overwrite an unread slot", pick_queue);
  a_records_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(record_count) <= RECORDS);

  // Track the entries whose descriptor fields are written
  logic [NUM_ENTRIES-1:0] entry_filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_filled <= '0;
    end else begin
      if (entry_valid) entry_filled[entry_id] <= 1'b1;
      if (response) entry_filled[release_entry] <= 1'b0;
    end
  end

  a_fields_once :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> !entry_filled[entry_id])
  else $error("alf_sched_cpl: descriptor fields of entry %0d written twice", entry_id);
  a_fields_before_report :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> entry_filled[result_entry])
  else
    $error(
        "alf_sched_cpl: report for entry %0d before its descriptor fields are written", result_entry
    );
`endif

endmodule
