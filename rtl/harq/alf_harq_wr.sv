// HARQ header and sum writes

module alf_harq_wr
  import alf_pkg::*;
#(
    parameter type mem_req_t = alf_mem_req_t,
    parameter type mem_wr_dat_t = alf_mem_wr_dat_t,
    parameter type mem_wr_rsp_t = alf_mem_wr_rsp_t,
    parameter int SRC_BEATS_W = 10,
    localparam int BUF_DEPTH = 32,
    localparam int BUF_CNT_W = $clog2(BUF_DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          hdr_req_valid,
    output logic                          hdr_req_ready,
    input  logic        [ AXI_ADDR_W-1:0] hdr_req_addr,
    input  logic                          hdr_req_format,
    output logic                          hdr_rsp_valid,
    output logic                          hdr_rsp_err,
    input  logic                          push,
    input  logic        [ AXI_DATA_W-1:0] push_data,
    output logic                          room,
    input  logic        [ AXI_ADDR_W-1:0] job_addr,
    input  logic                          job_clear,
    input  logic        [SRC_BEATS_W-1:0] job_total,
    input  logic        [            1:0] job_engine,
    input  logic                          err_clear,
    input  logic                          flush,
    input  logic                          drop,
    output logic        [  BUF_CNT_W-1:0] uncommitted,
    output logic                          pending,
    output logic                          reserve,
    output logic                          outcome_valid,
    output logic        [            1:0] outcome_engine,
    output logic                          outcome_err,
    output logic                          wr_req_valid,
    input  logic                          wr_req_ready,
    output mem_req_t                      wr_req,
    output logic                          wr_dat_valid,
    input  logic                          wr_dat_ready,
    output mem_wr_dat_t                   wr_dat,
    input  logic                          wr_rsp_valid,
    output logic                          wr_rsp_ready,
    input  mem_wr_rsp_t                   wr_rsp
);

  localparam int BURST = 16;
  localparam int ORDER_DEPTH = 16;
  localparam int ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int LEN_W = $clog2(BURST + 1);
  localparam int BURST_W = $clog2(BURST);
  localparam int BEAT_LSB = $clog2(BEAT_BYTES);
  localparam int OFFSET_W = 16;

  typedef struct packed {
    logic             hdr;
    logic             format;
    logic [LEN_W-1:0] beats;
  } order_t;

  typedef struct packed {
    logic       hdr;
    logic       last;
    logic [1:0] engine;
  } rsp_order_t;

  logic                            ports_on;
  logic          [  BUF_CNT_W-1:0] used;
  logic          [    BURST_W-1:0] next_line;
  logic          [      LEN_W-1:0] to_boundary;
  logic          [      LEN_W-1:0] chunk;
  logic                            chunk_ready;
  logic                            slot_free;
  logic                            order_room;
  logic                            room_ahead;
  logic                            load_hdr;
  logic                            load_data;
  logic          [   OFFSET_W-1:0] offset;
  logic          [      LEN_W-1:0] pending_count;
  order_t                          order_in;
  logic                            dat_order_in_ready;
  logic                            rsp_order_in_ready;
  logic                            dat_order_valid;
  order_t                          dat_order;
  logic                            dat_order_ready;
  logic          [ORDER_CNT_W-1:0] dat_order_count;
  logic                            rsp_order_valid;
  rsp_order_t                      rsp_order;
  rsp_order_t                      rsp_order_in;
  logic                            data_err;
  logic                            load_last;
  logic                            rsp_order_ready;
  logic          [ORDER_CNT_W-1:0] rsp_order_count;
  logic                            buf_valid;
  logic                            buf_ready;
  logic          [ AXI_DATA_W-1:0] buf_data;
  logic          [      LEN_W-1:0] dat_beat;
  logic                            dat_last;
  logic                            dat_take;
  logic                            rsp_take;
  logic                            data_rsp;
  alf_harq_hdr_t                   invalid_hdr;

  // Hold every ready and valid low until reset has been released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ports_on <= 1'b0;
    else ports_on <= 1'b1;
  end

  // Sum beats, made visible to the data channel once their request is issued
  alf_harq_buf #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_sums (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push),
      .push_data   (push_data),
      .commit      (load_data),
      .commit_beats(BUF_CNT_W'(chunk)),
      .rewind      (drop),
      .out_valid   (buf_valid),
      .out_ready   (buf_ready),
      .out_data    (buf_data),
      .used        (used),
      .uncommitted (uncommitted)
  );

  // Decide the room a cycle ahead, counting this cycle's push but not its pop, so the step of the
  // combine stage starts at a flop. A popped entry is offered one cycle late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) room_ahead <= 1'b0;
    else room_ahead <= 32'(used) + 32'(push) < BUF_DEPTH;
  end

  assign room = ports_on && room_ahead;

  // End every request on a 16-beat boundary, so the master never splits one at 4 KB
  assign next_line = job_addr[BEAT_LSB+:BURST_W] + offset[BURST_W-1:0];
  assign to_boundary = LEN_W'(BURST) - LEN_W'(next_line);

  // Issue a burst up to the boundary that does not hold the last beat of the job, or the rest on
  // its flush
  assign chunk = (32'(uncommitted) > 32'(to_boundary)) ? to_boundary : LEN_W'(uncommitted);
  assign chunk_ready = !drop &&
      (((32'(uncommitted) >= 32'(to_boundary)) &&
        (32'(offset) + 32'(to_boundary) < 32'(job_total))) ||
       (flush && uncommitted != '0));
  assign load_last = flush && (32'(chunk) == 32'(uncommitted));
  assign reserve = load_data && load_last;

  // One request register, header writes first
  assign slot_free = !wr_req_valid || wr_req_ready;
  assign order_room = (32'(dat_order_count) < ORDER_DEPTH) && (32'(rsp_order_count) < ORDER_DEPTH);
  assign load_hdr = ports_on && slot_free && order_room && hdr_req_valid;
  assign load_data = ports_on && slot_free && order_room && !hdr_req_valid && chunk_ready;
  assign hdr_req_ready = load_hdr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_valid <= 1'b0;
      wr_req <= '0;
      offset <= '0;
    end else begin
      if (load_hdr) begin
        wr_req_valid <= 1'b1;
        wr_req.addr  <= hdr_req_addr;
        wr_req.beats <= MAX_BEATS_W'(1);
      end else if (load_data) begin
        wr_req_valid <= 1'b1;
        wr_req.addr  <= job_addr + AXI_ADDR_W'(32'(offset) * BEAT_BYTES);
        wr_req.beats <= MAX_BEATS_W'(chunk);
      end else if (wr_req_ready) begin
        wr_req_valid <= 1'b0;
      end

      if (job_clear) offset <= '0;
      else if (load_data) offset <= offset + OFFSET_W'(chunk);
    end
  end

  // Request order for the data channel and for the responses
  assign order_in = '{
          hdr: load_hdr,
          format: hdr_req_format,
          beats: load_hdr ? LEN_W'(1) : chunk
      };

  alf_fifo #(
      .T    (order_t),
      .DEPTH(ORDER_DEPTH)
  ) u_dat_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_hdr || load_data),
      .in_ready (dat_order_in_ready),
      .in_data  (order_in),
      .out_valid(dat_order_valid),
      .out_ready(dat_order_ready),
      .out_data (dat_order),
      .count    (dat_order_count)
  );

  assign rsp_order_in = '{hdr: load_hdr, last: load_data && load_last, engine: job_engine};

  alf_fifo #(
      .T    (rsp_order_t),
      .DEPTH(ORDER_DEPTH)
  ) u_rsp_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_hdr || load_data),
      .in_ready (rsp_order_in_ready),
      .in_data  (rsp_order_in),
      .out_valid(rsp_order_valid),
      .out_ready(rsp_order_ready),
      .out_data (rsp_order),
      .count    (rsp_order_count)
  );

  // Data beats: an invalid header beat with the destination format, or the committed sums
  assign dat_last = (dat_beat == dat_order.beats - LEN_W'(1));
  assign wr_dat_valid = ports_on && dat_order_valid && (dat_order.hdr || buf_valid);
  assign dat_take = wr_dat_valid && wr_dat_ready;
  assign buf_ready = dat_take && !dat_order.hdr;
  assign dat_order_ready = dat_take && dat_last;

  always_comb begin
    invalid_hdr = '0;
    invalid_hdr.format = 2'(dat_order.format);
    wr_dat = '0;
    wr_dat.data = dat_order.hdr ? AXI_DATA_W'(invalid_hdr) : buf_data;
    wr_dat.strb = '1;
    wr_dat.last = dat_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dat_beat <= '0;
    else if (dat_take) dat_beat <= dat_last ? '0 : dat_beat + LEN_W'(1);
  end

  // Responses go to the header stage or to the outcome of the sum writes
  assign wr_rsp_ready = ports_on;
  assign rsp_take = wr_rsp_valid && wr_rsp_ready;
  assign rsp_order_ready = rsp_take;
  assign hdr_rsp_valid = rsp_take && rsp_order.hdr;
  assign hdr_rsp_err = wr_rsp.err;
  assign data_rsp = rsp_take && !rsp_order.hdr;
  assign pending = (pending_count != '0);

  // Collect the errors of a job's sum writes, and close its outcome on its last response
  assign outcome_valid = data_rsp && rsp_order.last;
  assign outcome_engine = rsp_order.engine;
  assign outcome_err = data_err || wr_rsp.err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count <= '0;
      data_err <= 1'b0;
    end else begin
      pending_count <= pending_count + LEN_W'(load_data) - LEN_W'(data_rsp);
      if (outcome_valid || err_clear) data_err <= 1'b0;
      else if (data_rsp && wr_rsp.err) data_err <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_hdr || load_data |-> dat_order_in_ready && rsp_order_in_ready);
  a_rsp_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) wr_rsp_valid |-> rsp_order_valid);
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> room && !drop);
  a_room_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) room |-> 32'(used) < BUF_DEPTH);
  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dat_order_valid && !dat_order.hdr && !buf_valid |-> !dat_take);
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_clear |-> uncommitted == '0 && !load_data);
  a_err_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) err_clear |-> pending_count == '0);
  a_last_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_data && load_last |-> 32'(offset) + 32'(chunk) == 32'(job_total));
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
                   !rst_n && reset_applied |->
                       !wr_req_valid && !wr_dat_valid && !wr_rsp_ready && !room);
`endif

endmodule
