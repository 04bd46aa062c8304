// HARQ header stage

module alf_harq_hdr
  import alf_pkg::*;
#(
    parameter int SRC_BEATS_W = 10,
    parameter type job_t = alf_job_t,
    parameter type rep_t = alf_report_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_job_valid,
    output logic                   in_job_ready,
    input  job_t                   in_job,
    output logic                   out_job_valid,
    input  logic                   out_job_ready,
    output job_t                   out_job,
    output logic                   rd_req_valid,
    input  logic                   rd_req_ready,
    output logic [ AXI_ADDR_W-1:0] rd_req_addr,
    input  logic                   rd_beat_valid,
    input  logic [ AXI_DATA_W-1:0] rd_beat_data,
    input  logic                   rd_beat_err,
    output logic                   wr_req_valid,
    input  logic                   wr_req_ready,
    output logic [ AXI_ADDR_W-1:0] wr_req_addr,
    output logic                   wr_req_format,
    input  logic                   wr_rsp_valid,
    input  logic                   wr_rsp_err,
    output logic                   fetch_valid,
    input  logic                   fetch_ready,
    output logic [ AXI_ADDR_W-1:0] fetch_addr,
    output logic [SRC_BEATS_W-1:0] fetch_beats,
    output logic                   rep_valid,
    input  logic                   rep_ready,
    output rep_t                   rep
);

  localparam int JOBS = 4;
  localparam int CNT_W = $clog2(JOBS + 1);
  localparam logic [HARQ_CNT_W-1:0] COUNT_MAX = '1;
  localparam int SEQ_W = $clog2(JOBS) + 2;

  localparam int LINE_LSB = $clog2(HDR_BYTES);
  localparam int SLOT_W = $clog2(JOBS);

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic                  format;
    logic [SEQ_W-1:0]      reads_before;
    logic [SEQ_W-1:0]      wait_until;
  } write_t;

  typedef struct packed {
    logic                  err;
    logic                  valid;
    logic [15:0]           k;
    logic [PSET_W-1:0]     pset;
    logic [HARQ_CNT_W-1:0] count;
    logic [1:0]            format;
    logic [CODE_W-1:0]     code;
  } result_t;

  logic                           ports_on;
  logic                           job_push;
  logic                           head_valid;
  logic                           head_pop;
  job_t                           head;
  logic          [     CNT_W-1:0] job_count;
  logic                           rd_in_ready;
  logic                           job_in_ready;
  logic          [     CNT_W-1:0] rd_count;
  logic          [     CNT_W-1:0] wr_count;
  logic          [     CNT_W-1:0] result_count;
  logic          [     CNT_W-1:0] status_count;
  logic                           wr_in_ready;
  logic                           wr_head_valid;
  logic                           wr_head_pop;
  write_t                         wr_entry;
  write_t                         wr_head;
  logic          [     SEQ_W-1:0] rd_queued;
  logic          [     SEQ_W-1:0] rd_returned;
  logic          [     SEQ_W-1:0] rd_lag;
  logic                           reads_back;
  logic          [AXI_ADDR_W-1:LINE_LSB] read_line      [JOBS];
  logic          [     SEQ_W-1:0] wait_until;
  result_t                        beat_result;
  // Reserved header bits are ignored on read
  /* verilator lint_off UNUSEDSIGNAL */
  alf_harq_hdr_t                  beat_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           result_valid;
  logic                           result_ready;
  result_t                        result;
  logic                           result_in_ready;
  logic                           status_valid;
  logic                           status_ready;
  logic                           status_err;
  logic                           status_in_ready;
  logic                           decided;
  logic                           bus_error;
  logic                           mismatch;
  logic                           code_mismatch;
  logic                           pass;
  logic                           fail;
  logic          [HARQ_CNT_W-1:0] count_next;

  // Hold every ready and valid low until reset has been released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ports_on <= 1'b0;
    else ports_on <= 1'b1;
  end

  // Take a job and queue its header read and header write in the same cycle
  assign in_job_ready = ports_on && (32'(job_count) < JOBS);
  assign job_push = in_job_valid && in_job_ready;

  alf_fifo #(
      .T    (job_t),
      .DEPTH(JOBS)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (job_in_ready),
      .in_data  (in_job),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (job_count)
  );

  alf_fifo #(
      .T    (logic [AXI_ADDR_W-1:0]),
      .DEPTH(JOBS)
  ) u_rd_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push && in_job.harq_combine),
      .in_ready (rd_in_ready),
      .in_data  (in_job.harq_src_addr),
      .out_valid(rd_req_valid),
      .out_ready(rd_req_ready),
      .out_data (rd_req_addr),
      .count    (rd_count)
  );

  assign wr_entry = '{
          addr: in_job.harq_dst_addr,
          format: in_job.harq_fmt,
          reads_before: rd_queued,
          wait_until: wait_until
      };

  alf_fifo #(
      .T    (write_t),
      .DEPTH(JOBS)
  ) u_wr_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push && in_job.harq_store),
      .in_ready (wr_in_ready),
      .in_data  (wr_entry),
      .out_valid(wr_head_valid),
      .out_ready(wr_head_pop),
      .out_data (wr_head),
      .count    (wr_count)
  );

  // Count header reads queued and returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_queued   <= '0;
      rd_returned <= '0;
    end else begin
      if (job_push && in_job.harq_combine) rd_queued <= rd_queued + SEQ_W'(1);
      if (rd_beat_valid) rd_returned <= rd_returned + SEQ_W'(1);
    end
  end

  // Source line of every header read still open
  always_ff @(posedge clk) begin
    if (job_push && in_job.harq_combine) begin
      read_line[rd_queued[SLOT_W-1:0]] <= in_job.harq_src_addr[AXI_ADDR_W-1:LINE_LSB];
    end
  end

  // Hold an invalidating header write until the newest open header read of the same buffer has
  // returned, because IDs 8 and 9 are not ordered. Reads of other buffers do not hold it.
  always_comb begin
    wait_until = rd_returned;
    for (int j = 0; j < JOBS; j++) begin
      logic [SEQ_W-1:0] seq;
      logic [SLOT_W-1:0] slot;
      seq  = rd_returned + SEQ_W'(j);
      slot = rd_returned[SLOT_W-1:0] + SLOT_W'(j);
      if (SEQ_W'(j) < SEQ_W'(rd_queued - rd_returned) &&
          read_line[slot] == in_job.harq_dst_addr[AXI_ADDR_W-1:LINE_LSB]) begin
        wait_until = seq + SEQ_W'(1);
      end
    end
  end

  assign rd_lag = wr_head.wait_until - rd_returned;
  assign reads_back = rd_lag == '0 || rd_lag[SEQ_W-1];
  assign wr_req_valid = wr_head_valid && reads_back;
  assign wr_req_addr = wr_head.addr;
  assign wr_req_format = wr_head.format;
  assign wr_head_pop = wr_req_valid && wr_req_ready;

  // Header read results and header write responses, in job order
  assign beat_hdr = alf_harq_hdr_t'(rd_beat_data);
  assign beat_result = '{
          err: rd_beat_err,
          valid: beat_hdr.valid,
          k: beat_hdr.k,
          pset: beat_hdr.pset,
          count: beat_hdr.count,
          format: beat_hdr.format,
          code: beat_hdr.code
      };

  alf_fifo #(
      .T    (result_t),
      .DEPTH(JOBS)
  ) u_result (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_beat_valid),
      .in_ready (result_in_ready),
      .in_data  (beat_result),
      .out_valid(result_valid),
      .out_ready(result_ready),
      .out_data (result),
      .count    (result_count)
  );

  alf_fifo #(
      .T    (logic),
      .DEPTH(JOBS)
  ) u_status (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_rsp_valid),
      .in_ready (status_in_ready),
      .in_data  (wr_rsp_err),
      .out_valid(status_valid),
      .out_ready(status_ready),
      .out_data (status_err),
      .count    (status_count)
  );

  // Check the head job once its header traffic is back
  assign decided = head_valid && (!head.harq_combine || result_valid) &&
      (!head.harq_store || status_valid);
  assign bus_error = (head.harq_combine && result.err) || (head.harq_store && status_err);
  assign mismatch = head.harq_combine &&
      (!result.valid || result.k != 16'(head.k) || result.pset != head.pset || result.format[1]);
  assign code_mismatch = head.harq_combine && (result.code != head.code);
  assign fail = decided && (bus_error || mismatch || code_mismatch);

  // Hand the job on, and queue a combining job for its source reads
  assign out_job_valid = decided && !fail && (!head.harq_combine || fetch_ready);
  assign fetch_valid = pass && head.harq_combine;
  assign fetch_addr = head.harq_src_addr;
  // Count the source in beats of its own format
  assign fetch_beats = result.format[0] ? SRC_BEATS_W'(3 * (32'(head.k) >> 7)) :
      SRC_BEATS_W'(3 * (32'(head.k) >> 6));
  assign pass = out_job_valid && out_job_ready;

  always_comb begin
    if (result.count == COUNT_MAX) count_next = COUNT_MAX;
    else count_next = result.count + HARQ_CNT_W'(1);
    out_job = head;
    out_job.harq_src_fmt = head.harq_combine && result.format[0];
    if (head.harq_combine) out_job.harq_count = count_next;
    else if (head.harq_store) out_job.harq_count = HARQ_CNT_W'(1);
  end

  assign head_pop = pass || (fail && !rep_valid);
  assign result_ready = head_pop && head.harq_combine;
  assign status_ready = head_pop && head.harq_store;

  // Report a failed job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rep_valid <= 1'b0;
    else if (fail && !rep_valid) rep_valid <= 1'b1;
    else if (rep_ready) rep_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (fail && !rep_valid) begin
      rep <= '0;
      rep.qid <= head.qid;
      rep.rob_idx <= head.rob_idx;
      rep.engine <= head.engine;
      rep.engine_valid <= 1'b1;
      rep.status <= bus_error ? ST_BUS_ERROR : ST_HARQ_MISMATCH;
    end
  end

`ifndef SYNTHESIS
  logic write_clear;

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_in_ready);
  a_traffic_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(rd_count) + 32'(result_count) <= 32'(job_count) &&
                   32'(wr_count) + 32'(status_count) <= 32'(job_count));
  a_rd_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_push && in_job.harq_combine |-> rd_in_ready);
  a_wr_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_push && in_job.harq_store |-> wr_in_ready);
  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_beat_valid |-> result_in_ready);
  a_status_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_rsp_valid |-> status_in_ready);
  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(SEQ_W'(rd_queued - rd_returned)) <= JOBS);
  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_head_valid |->
                       SEQ_W'(wr_head.reads_before - wr_head.wait_until) <= SEQ_W'(JOBS));

  // No earlier header read of the written line is open when the write is issued
  always_comb begin
    logic [SEQ_W-1:0] earlier;
    earlier = wr_head.reads_before - rd_returned;
    write_clear = 1'b1;
    for (int j = 0; j < JOBS; j++) begin
      logic [SLOT_W-1:0] slot;
      slot = rd_returned[SLOT_W-1:0] + SLOT_W'(j);
      if (!earlier[SEQ_W-1] && SEQ_W'(j) < earlier &&
          read_line[slot] == wr_head.addr[AXI_ADDR_W-1:LINE_LSB]) begin
        write_clear = 1'b0;
      end
    end
  end

  a_write_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> write_clear);
  a_result_owned :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> head_valid);
  a_status_owned :
  assert property (@(posedge clk) disable iff (!rst_n) status_valid |-> head_valid);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_job_valid && !out_job_ready |=> out_job_valid && $stable(
      out_job
  ));
  a_out_format :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_job_valid |-> (!out_job.harq_src_fmt || out_job.harq_combine) &&
                       (!out_job.harq_fmt || out_job.harq_store));
  a_source_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_job_valid && out_job.harq_combine |-> result.code == out_job.code);
  a_fetch_format :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_valid |-> !result.format[1] && result_valid);
  a_rep_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rep_valid && !rep_ready |=> rep_valid && $stable(rep));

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
                   !rst_n && reset_applied |-> !in_job_ready && !out_job_valid && !rep_valid);
`endif

endmodule
