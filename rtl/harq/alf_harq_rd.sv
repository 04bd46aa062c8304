// HARQ header and source reads

module alf_harq_rd
  import alf_pkg::*;
#(
    parameter int SRC_BEATS_W = 10,
    parameter int JOB_SEQ_W = 4,
    parameter type mem_req_t = alf_mem_req_t,
    parameter type mem_rd_rsp_t = alf_mem_rd_rsp_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          hdr_req_valid,
    output logic                          hdr_req_ready,
    input  logic        [ AXI_ADDR_W-1:0] hdr_req_addr,
    output logic                          hdr_beat_valid,
    output logic        [ AXI_DATA_W-1:0] hdr_beat_data,
    output logic                          hdr_beat_err,
    input  logic                          fetch_valid,
    output logic                          fetch_ready,
    input  logic        [ AXI_ADDR_W-1:0] fetch_addr,
    input  logic        [SRC_BEATS_W-1:0] fetch_beats,
    input  logic                          cancel_valid,
    input  logic        [  JOB_SEQ_W-1:0] cancel_seq,
    output logic                          cancel_current,
    output logic                          cancel_passed,
    output logic        [SRC_BEATS_W-1:0] cancel_issued,
    output logic                          src_valid,
    input  logic                          src_ready,
    output logic        [ AXI_DATA_W-1:0] src_data,
    output logic                          src_err,
    output logic                          rd_req_valid,
    input  logic                          rd_req_ready,
    output mem_req_t                      rd_req,
    input  logic                          rd_rsp_valid,
    output logic                          rd_rsp_ready,
    input  mem_rd_rsp_t                   rd_rsp
);

  localparam int BUF_DEPTH = 256;
  localparam int BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam int BURST = 16;
  localparam int FETCH_DEPTH = 4;
  localparam int ORDER_DEPTH = 32;
  localparam int ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BEAT_LSB = $clog2(BEAT_BYTES);
  localparam int BURST_W = $clog2(BURST);

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [SRC_BEATS_W-1:0] beats;
  } fetch_t;

  logic                     ports_on;
  logic                     fetch_head_valid;
  logic                     fetch_pop;
  fetch_t                   fetch_in;
  fetch_t                   fetch_head;
  logic   [SRC_BEATS_W-1:0] left;
  logic   [ AXI_ADDR_W-1:0] next_addr;
  logic   [  BUF_CNT_W-1:0] reserved;
  logic   [SRC_BEATS_W-1:0] chunk;
  logic   [SRC_BEATS_W-1:0] to_boundary;
  logic                     data_want;
  logic                     slot_free;
  logic                     load_hdr;
  logic                     load_data;
  logic   [            2:0] fetch_count;
  logic                     order_in_ready;
  logic                     order_valid;
  logic                     order_hdr;
  logic   [ORDER_CNT_W-1:0] order_count;
  logic                     rsp_take;
  logic                     data_push;
  logic                     src_pop;
  logic   [   AXI_DATA_W:0] src_word;
  logic   [  BUF_CNT_W-1:0] buf_used;
  logic   [  BUF_CNT_W-1:0] buf_uncommitted;
  logic   [  JOB_SEQ_W-1:0] pop_seq;
  logic   [  JOB_SEQ_W-1:0] pops_since;
  logic   [SRC_BEATS_W-1:0] issued;
  logic                     skip_valid;
  logic   [  JOB_SEQ_W-1:0] skip_seq;
  logic                     skip_now;
  logic                     stop_now;

  // Hold every ready and valid low until reset has been released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ports_on <= 1'b0;
    else ports_on <= 1'b1;
  end

  // Combining jobs waiting for their source reads
  assign fetch_in = '{addr: fetch_addr, beats: fetch_beats};

  alf_fifo #(
      .T    (fetch_t),
      .DEPTH(FETCH_DEPTH)
  ) u_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_valid),
      .in_ready (fetch_ready),
      .in_data  (fetch_in),
      .out_valid(fetch_head_valid),
      .out_ready(fetch_pop),
      .out_data (fetch_head),
      .count    (fetch_count)
  );

  assign fetch_pop = fetch_head_valid && (left == '0);

  // Place of a cancelled job: the one being fetched, one already fetched, or one still queued
  assign pops_since = pop_seq - cancel_seq;
  assign cancel_current = cancel_valid && (pops_since == JOB_SEQ_W'(1));
  assign cancel_passed = cancel_valid && !pops_since[JOB_SEQ_W-1] && (pops_since > JOB_SEQ_W'(1));
  assign cancel_issued = issued;
  assign stop_now = cancel_current;
  assign skip_now = (skip_valid && skip_seq == pop_seq) || (cancel_valid && cancel_seq == pop_seq);

  // Next source request, credited against free buffer space
  // End every request on a 16-beat boundary, so the master never splits one at 4 KB and each
  // request holds one of the client's 16 bursts
  assign to_boundary = SRC_BEATS_W'(BURST) - SRC_BEATS_W'(next_addr[BEAT_LSB+:BURST_W]);
  assign chunk = (left > to_boundary) ? to_boundary : left;
  assign data_want = (left != '0) && (32'(reserved) + 32'(chunk) <= BUF_DEPTH);

  // One request register, header reads first
  assign slot_free = !rd_req_valid || rd_req_ready;
  assign load_hdr = slot_free && hdr_req_valid && order_in_ready;
  assign load_data = slot_free && !hdr_req_valid && data_want && order_in_ready && !stop_now;
  assign hdr_req_ready = load_hdr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid <= 1'b0;
      rd_req <= '0;
      left <= '0;
      next_addr <= '0;
      reserved <= '0;
      issued <= '0;
      pop_seq <= '0;
      skip_valid <= 1'b0;
      skip_seq <= '0;
    end else begin
      if (load_hdr) begin
        rd_req_valid <= 1'b1;
        rd_req.addr  <= hdr_req_addr;
        rd_req.beats <= MAX_BEATS_W'(1);
      end else if (load_data) begin
        rd_req_valid <= 1'b1;
        rd_req.addr  <= next_addr;
        rd_req.beats <= MAX_BEATS_W'(chunk);
      end else if (rd_req_ready) begin
        rd_req_valid <= 1'b0;
      end

      if (fetch_pop) begin
        left <= skip_now ? '0 : fetch_head.beats;
        next_addr <= fetch_head.addr + AXI_ADDR_W'(BEAT_BYTES);
        issued <= '0;
      end else if (stop_now) begin
        left <= '0;
      end else if (load_data) begin
        left <= left - chunk;
        next_addr <= next_addr + AXI_ADDR_W'(32'(chunk) * BEAT_BYTES);
        issued <= issued + chunk;
      end

      // Job sequence, and a cancel of a job not fetched yet
      if (fetch_pop) pop_seq <= pop_seq + JOB_SEQ_W'(1);
      if (fetch_pop && skip_now) skip_valid <= 1'b0;
      else if (cancel_valid && cancel_seq == pop_seq) begin
        skip_valid <= 1'b1;
        skip_seq   <= cancel_seq;
      end

      reserved <= reserved + (load_data ? BUF_CNT_W'(chunk) : '0) - BUF_CNT_W'(src_pop);
    end
  end

  // Kind of each request, in request order
  alf_fifo #(
      .T    (logic),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_hdr || load_data),
      .in_ready (order_in_ready),
      .in_data  (load_hdr),
      .out_valid(order_valid),
      .out_ready(rsp_take && rd_rsp.last),
      .out_data (order_hdr),
      .count    (order_count)
  );

  // Route read data; the buffer space was reserved, so it is never held back
  assign rd_rsp_ready = ports_on;
  assign rsp_take = rd_rsp_valid && rd_rsp_ready;
  assign hdr_beat_valid = rsp_take && order_hdr;
  assign hdr_beat_data = rd_rsp.data;
  assign hdr_beat_err = rd_rsp.err;
  assign data_push = rsp_take && !order_hdr;

  alf_harq_buf #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(BUF_DEPTH)
  ) u_source (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (data_push),
      .push_data   ({rd_rsp.err, rd_rsp.data}),
      .commit      (data_push),
      .commit_beats(BUF_CNT_W'(1)),
      .rewind      (1'b0),
      .out_valid   (src_valid),
      .out_ready   (src_ready),
      .out_data    (src_word),
      .used        (buf_used),
      .uncommitted (buf_uncommitted)
  );

  assign src_pop  = src_valid && src_ready;
  assign src_data = src_word[AXI_DATA_W-1:0];
  assign src_err  = src_word[AXI_DATA_W];

`ifndef SYNTHESIS
  a_fetch_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fetch_count) <= FETCH_DEPTH);
  a_rsp_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> order_valid);
  a_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(reserved) <= BUF_DEPTH && buf_used <= reserved);
  a_committed :
  assert property (@(posedge clk) disable iff (!rst_n) buf_uncommitted == '0);
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ));
  a_cancel_near :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid |-> !pops_since[JOB_SEQ_W-1]);
  // A job is queued here in the cycle it leaves for rate recovery, and the reads of every earlier
  // job are requested or stopped before that job ends in the combine stage. The fetcher has
  // therefore taken a job before its end mark can cancel it, and a skip is never armed.
  a_cancel_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid |-> pops_since != '0)
  else $error("alf_harq_rd: cancel of job %0d before the fetcher took it", cancel_seq);
  a_skip_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
                   skip_valid |-> fetch_head_valid || (cancel_valid && cancel_seq == skip_seq));
  a_order_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(order_count) <= ORDER_DEPTH);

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
                   !rst_n && reset_applied |-> !rd_req_valid && !rd_rsp_ready && !src_valid);
`endif

endmodule
