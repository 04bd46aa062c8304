// HARQ write path proof harness

module alf_harq_wr_formal
  import alf_pkg::*;
#(
    parameter int SRC_BEATS_W = 10,
    parameter int MAX_TOTAL   = 384
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              hdr_req_valid,
    input logic            [ AXI_ADDR_W-1:0] hdr_req_addr,
    input logic                              hdr_req_format,
    input logic                              push,
    input logic            [ AXI_DATA_W-1:0] push_data,
    input logic            [ AXI_ADDR_W-1:0] job_addr,
    input logic                              job_clear,
    input logic            [SRC_BEATS_W-1:0] job_total,
    input logic            [            1:0] job_engine,
    input logic                              err_clear,
    input logic                              flush,
    input logic                              drop,
    input logic                              wr_req_ready,
    input logic                              wr_dat_ready,
    input logic                              wr_rsp_valid,
    input alf_mem_wr_rsp_t                   wr_rsp
);

  localparam int BUF_CNT_W = $clog2(32 + 1);

  logic                            hdr_req_ready;
  logic                            hdr_rsp_valid;
  logic                            hdr_rsp_err;
  logic                            room;
  logic            [BUF_CNT_W-1:0] uncommitted;
  logic                            pending;
  logic                            reserve;
  logic                            outcome_valid;
  logic            [          1:0] outcome_engine;
  logic                            outcome_err;
  logic                            wr_req_valid;
  alf_mem_req_t                    wr_req;
  logic                            wr_dat_valid;
  alf_mem_wr_dat_t                 wr_dat;
  logic                            wr_rsp_ready;

  alf_harq_wr #(
      .SRC_BEATS_W(SRC_BEATS_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .hdr_req_valid (hdr_req_valid),
      .hdr_req_ready (hdr_req_ready),
      .hdr_req_addr  (hdr_req_addr),
      .hdr_req_format(hdr_req_format),
      .hdr_rsp_valid (hdr_rsp_valid),
      .hdr_rsp_err   (hdr_rsp_err),
      .push          (push),
      .push_data     (push_data),
      .room          (room),
      .job_addr      (job_addr),
      .job_clear     (job_clear),
      .job_total     (job_total),
      .job_engine    (job_engine),
      .err_clear     (err_clear),
      .flush         (flush),
      .drop          (drop),
      .uncommitted   (uncommitted),
      .pending       (pending),
      .reserve       (reserve),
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

  // Start in reset
  logic init_done = 1'b0;

  always_ff @(posedge clk) init_done <= 1'b1;

  always_comb begin
    if (!init_done) assume (!rst_n);
  end

  // The combine stage holds a job's sum address and size, pushes at most its size, flushes only
  // a complete job, and starts the next job only on an idle buffer
  logic [AXI_ADDR_W-1:0] last_job_addr;
  logic [SRC_BEATS_W-1:0] last_job_total;
  logic [SRC_BEATS_W-1:0] pushed;
  logic dropped;
  logic hdr_waiting;
  logic [AXI_ADDR_W-1:0] last_hdr_addr;

  always_ff @(posedge clk) begin
    last_job_addr  <= job_addr;
    last_job_total <= job_total;
    last_hdr_addr  <= hdr_req_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= '0;
      dropped <= 1'b0;
      hdr_waiting <= 1'b0;
    end else begin
      hdr_waiting <= hdr_req_valid && !hdr_req_ready;
      if (job_clear) begin
        pushed  <= '0;
        dropped <= 1'b0;
      end else if (drop) begin
        pushed  <= SRC_BEATS_W'(u_dut.offset);
        dropped <= 1'b1;
      end else if (push) begin
        pushed <= pushed + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (job_addr[5:0] == '0 && job_addr[AXI_ADDR_W-1:40] == '0);
      assume (job_total != '0 && 32'(job_total) <= MAX_TOTAL);
      if (init_done && !job_clear) begin
        assume (job_addr == last_job_addr && job_total == last_job_total);
      end
      if (push) assume (room && !drop && !dropped && pushed < job_total);
      if (flush) assume (!dropped && pushed == job_total && !job_clear);
      if (drop) assume (!push && !job_clear);
      if (job_clear) assume (uncommitted == '0 && !u_dut.load_data && !push);
      if (err_clear) assume (u_dut.pending_count == '0);
      if (hdr_waiting) assume (hdr_req_valid && hdr_req_addr == last_hdr_addr);
      if (wr_rsp_valid) assume (u_props.open != '0);
    end
  end

  // Response order queue against the requests the properties follow
  localparam int ORDER_DEPTH = 16;
  localparam int ORDER_PTR_W = 4;

  typedef struct packed {
    logic       hdr;
    logic       last;
    logic [1:0] engine;
  } rsp_order_t;

  rsp_order_t order[ORDER_DEPTH];
  rsp_order_t order_tail;
  logic [ORDER_DEPTH-1:0] order_ok;

  always_comb begin
    for (int i = 0; i < ORDER_DEPTH; i++) begin
      order[i] = rsp_order_t'(u_dut.u_rsp_order.slots[u_dut.u_rsp_order.rd_ptr+ORDER_PTR_W'(i)]);
      order_ok[i] = (i >= 32'(u_props.open)) ||
          (order[i].hdr == u_props.headers[i] && order[i].last == u_props.closes[i]);
    end
    order_tail = rsp_order_t'(u_dut.u_rsp_order.slots[u_dut.u_rsp_order.wr_ptr-ORDER_PTR_W'(1)]);
  end

  // Strengthening invariants
  logic [5:0] read_ahead;
  logic [5:0] commit_ahead;

  assign read_ahead   = u_dut.u_sums.read_ptr - u_dut.u_sums.out_ptr;
  assign commit_ahead = u_dut.u_sums.commit_ptr - u_dut.u_sums.out_ptr;

  always_comb begin
    if (rst_n) begin
      a_pushed :
      assert (32'(pushed) == 32'(u_dut.offset) + 32'(uncommitted) &&
                         (job_clear || pushed <= job_total));
      a_buffer :
      assert (32'(uncommitted) <= 32 && 32'(u_dut.used) <= 32 &&
                         uncommitted <= u_dut.used && read_ahead <= commit_ahead &&
                         commit_ahead <= 6'(u_dut.used) &&
                         32'(read_ahead) == 32'(u_dut.u_sums.stage_count) +
                         32'(u_dut.u_sums.read_pending) && 32'(u_dut.u_sums.stage_count) <= 2);
      a_order :
      assert (&order_ok && 32'(u_dut.u_rsp_order.count) <= ORDER_DEPTH &&
                        32'(u_dut.u_rsp_order.count) ==
                        32'(u_props.open) + 32'(wr_req_valid) &&
                        u_dut.u_rsp_order.wr_ptr == u_dut.u_rsp_order.rd_ptr +
                        ORDER_PTR_W'(u_dut.u_rsp_order.count));
      if (wr_req_valid && u_props.req_waiting) begin
        a_waiting :
        assert (order_tail.hdr == u_props.req_hdr_held &&
                            order_tail.last == u_props.req_closes_held);
      end
      if (u_props.req_new && u_props.req_hdr) begin
        a_new_hdr : assert (order_tail.hdr && !order_tail.last);
      end
      if (u_props.req_new && !u_props.req_hdr) begin
        a_new_sum :
        assert (!order_tail.hdr &&
                            wr_req.addr + AXI_ADDR_W'(wr_req.beats) * AXI_ADDR_W'(64) ==
                            u_props.job_start + AXI_ADDR_W'(u_dut.offset) * AXI_ADDR_W'(64) &&
                            order_tail.last == (32'(u_dut.offset) == 32'(last_job_total)) &&
                            32'(u_dut.offset) <= 32'(last_job_total) && wr_req.beats != '0 &&
                            wr_req.beats <= 9'd16);
      end
    end
  end

  alf_harq_wr_props #(
      .SRC_BEATS_W(SRC_BEATS_W)
  ) u_props (
      .clk          (clk),
      .rst_n        (rst_n),
      .hdr_req_valid(hdr_req_valid),
      .hdr_req_ready(hdr_req_ready),
      .hdr_req_addr (hdr_req_addr),
      .hdr_rsp_valid(hdr_rsp_valid),
      .job_addr     (job_addr),
      .job_total    (job_total),
      .outcome_valid(outcome_valid),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req       (wr_req),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp_ready (wr_rsp_ready)
  );

endmodule
