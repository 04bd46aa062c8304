// HARQ write path proof harness

module alf_harq_wr_formal
  import alf_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             hdr_req_valid,
    input logic            [AXI_ADDR_W-1:0] hdr_req_addr,
    input logic                             push,
    input logic            [AXI_DATA_W-1:0] push_data,
    input logic            [AXI_ADDR_W-1:0] job_addr,
    input logic                             job_clear,
    input logic                             flush,
    input logic                             drop,
    input logic                             wr_req_ready,
    input logic                             wr_dat_ready,
    input logic                             wr_rsp_valid,
    input alf_mem_wr_rsp_t                  wr_rsp
);

  localparam int BUF_CNT_W = $clog2(32 + 1);
  // Sum beats of a job at K = 8,192: three LLR streams of K positions, 64 to a beat
  localparam int MAX_SUMS = 384;
  localparam int ORDER_DEPTH = 16;
  localparam int ORDER_PTR_W = 4;

  logic                            hdr_req_ready;
  logic                            hdr_rsp_valid;
  logic                            hdr_rsp_err;
  logic                            room;
  logic            [BUF_CNT_W-1:0] uncommitted;
  logic                            pending;
  logic                            data_err;
  logic                            wr_req_valid;
  alf_mem_req_t                    wr_req;
  logic                            wr_dat_valid;
  alf_mem_wr_dat_t                 wr_dat;
  logic                            wr_rsp_ready;

  alf_harq_wr u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .hdr_req_valid(hdr_req_valid),
      .hdr_req_ready(hdr_req_ready),
      .hdr_req_addr (hdr_req_addr),
      .hdr_rsp_valid(hdr_rsp_valid),
      .hdr_rsp_err  (hdr_rsp_err),
      .push         (push),
      .push_data    (push_data),
      .room         (room),
      .job_addr     (job_addr),
      .job_clear    (job_clear),
      .flush        (flush),
      .drop         (drop),
      .uncommitted  (uncommitted),
      .pending      (pending),
      .data_err     (data_err),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req       (wr_req),
      .wr_dat_valid (wr_dat_valid),
      .wr_dat_ready (wr_dat_ready),
      .wr_dat       (wr_dat),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp_ready (wr_rsp_ready),
      .wr_rsp       (wr_rsp)
  );

  // Start in reset
  logic init_done = 1'b0;

  always_ff @(posedge clk) init_done <= 1'b1;

  always_comb begin
    if (!init_done) assume (!rst_n);
  end

  // The combine stage holds a job's sum address, pushes only with room and at most one job's
  // sums, and starts the next job
  // only when the buffer is idle and every sum write has its response
  logic [AXI_ADDR_W-1:0] last_job_addr;
  logic hdr_waiting;
  logic [AXI_ADDR_W-1:0] last_hdr_addr;
  logic [5:0] requests_open;

  always_ff @(posedge clk) begin
    last_job_addr <= job_addr;
    last_hdr_addr <= hdr_req_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_waiting   <= 1'b0;
      requests_open <= '0;
    end else begin
      hdr_waiting <= hdr_req_valid && !hdr_req_ready;
      requests_open <= requests_open + 6'(wr_req_valid && wr_req_ready) -
          6'(wr_rsp_valid && wr_rsp_ready);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (job_addr[5:0] == '0 && job_addr[AXI_ADDR_W-1:40] == '0);
      if (init_done && !job_clear) assume (job_addr == last_job_addr);
      if (push) assume (room && !drop && 32'(u_props.pushed) < MAX_SUMS);
      if (drop) assume (!push);
      if (job_clear) begin
        assume (u_dut.pending_count == '0 && uncommitted == '0 && !u_dut.load_data && !push);
      end
      if (hdr_waiting) assume (hdr_req_valid && hdr_req_addr == last_hdr_addr);
      if (wr_rsp_valid) assume (requests_open != '0);
    end
  end

  // Response order queue and sum buffer against the port counts
  logic [ORDER_DEPTH-1:0] order_hdr;
  logic [5:0] order_sums;
  logic [5:0] read_ahead;
  logic [5:0] commit_ahead;

  assign read_ahead   = u_dut.u_sums.read_ptr - u_dut.u_sums.out_ptr;
  assign commit_ahead = u_dut.u_sums.commit_ptr - u_dut.u_sums.out_ptr;

  always_comb begin
    order_sums = '0;
    for (int i = 0; i < ORDER_DEPTH; i++) begin
      order_hdr[i] = u_dut.u_rsp_order.slots[u_dut.u_rsp_order.rd_ptr+ORDER_PTR_W'(i)];
      if (i < 32'(u_dut.u_rsp_order.count) && !order_hdr[i]) order_sums = order_sums + 6'd1;
    end
  end

  // Strengthening invariants
  always_comb begin
    if (rst_n) begin
      a_pushed :
      assert (32'(u_dut.offset) + 32'(uncommitted) <= 32'(u_props.pushed) &&
                         32'(u_props.pushed) <= MAX_SUMS);
      a_buffer :
      assert (32'(uncommitted) <= 32 && 32'(u_dut.used) <= 32 &&
                         uncommitted <= u_dut.used && read_ahead <= commit_ahead &&
                         commit_ahead <= 6'(u_dut.used) &&
                         32'(read_ahead) == 32'(u_dut.u_sums.stage_count) +
                         32'(u_dut.u_sums.read_pending) && 32'(u_dut.u_sums.stage_count) <= 2);
      a_order :
      assert (32'(u_dut.u_rsp_order.count) <= ORDER_DEPTH &&
                        32'(u_dut.u_rsp_order.count) == 32'(requests_open) + 32'(wr_req_valid) &&
                        u_dut.u_rsp_order.wr_ptr == u_dut.u_rsp_order.rd_ptr +
                        ORDER_PTR_W'(u_dut.u_rsp_order.count) &&
                        32'(order_sums) == 32'(u_dut.pending_count) &&
                        32'(u_dut.pending_count) == 32'(u_props.sums_open_now));
      if (u_props.req_new) begin
        a_new : assert (order_hdr[requests_open[3:0]] == u_props.hdr_taken);
      end
      if (u_props.req_new && !u_props.hdr_taken) begin
        a_new_sum :
        assert (wr_req.addr + AXI_ADDR_W'(wr_req.beats) * AXI_ADDR_W'(64) ==
                            u_props.job_start + AXI_ADDR_W'(u_dut.offset) * AXI_ADDR_W'(64) &&
                            wr_req.beats != '0 && wr_req.beats <= 9'd16);
      end
    end
  end

  alf_harq_wr_props u_props (
      .clk          (clk),
      .rst_n        (rst_n),
      .hdr_req_valid(hdr_req_valid),
      .hdr_req_ready(hdr_req_ready),
      .hdr_req_addr (hdr_req_addr),
      .hdr_rsp_valid(hdr_rsp_valid),
      .push         (push),
      .job_addr     (job_addr),
      .job_clear    (job_clear),
      .pending      (pending),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req       (wr_req),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp_ready (wr_rsp_ready)
  );

endmodule
