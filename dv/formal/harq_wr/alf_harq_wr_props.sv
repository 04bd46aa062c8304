// HARQ write path properties

module alf_harq_wr_props
  import alf_pkg::*;
#(
    localparam int BEAT_BYTES = AXI_DATA_W / 8,
    localparam int COUNT_W = 17
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          hdr_req_valid,
    input logic                          hdr_req_ready,
    input logic         [AXI_ADDR_W-1:0] hdr_req_addr,
    input logic                          hdr_rsp_valid,
    input logic                          push,
    input logic         [AXI_ADDR_W-1:0] job_addr,
    input logic                          job_clear,
    input logic                          pending,
    input logic                          wr_req_valid,
    input logic                          wr_req_ready,
    input alf_mem_req_t                  wr_req,
    input logic                          wr_rsp_valid,
    input logic                          wr_rsp_ready
);

  // Previous cycle of the request port and of the job
  logic                  req_waiting;
  logic                  hdr_taken;
  logic [AXI_ADDR_W-1:0] hdr_addr_taken;
  logic [AXI_ADDR_W-1:0] job_start;
  logic [   COUNT_W-1:0] pushed;
  logic [   COUNT_W-1:0] pushed_before;

  // Count the sums pushed for the job since it started
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_waiting <= 1'b0;
      hdr_taken <= 1'b0;
      hdr_addr_taken <= '0;
      job_start <= '0;
      pushed <= '0;
      pushed_before <= '0;
    end else begin
      req_waiting <= wr_req_valid && !wr_req_ready;
      hdr_taken <= hdr_req_valid && hdr_req_ready;
      hdr_addr_taken <= hdr_req_addr;
      job_start <= job_addr;
      pushed_before <= pushed;
      if (job_clear) pushed <= '0;
      else if (push) pushed <= pushed + 1'b1;
    end
  end

  // A request the register has just loaded
  logic                  req_new;
  logic [AXI_ADDR_W-1:0] req_end;

  assign req_new = wr_req_valid && !req_waiting;
  assign req_end = wr_req.addr + AXI_ADDR_W'(wr_req.beats) * AXI_ADDR_W'(BEAT_BYTES);

  // Header writes are one beat at the header address, sum writes stay inside the sums pushed
  a_hdr_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(req_new && hdr_taken) || (wr_req.addr == hdr_addr_taken && wr_req.beats == 9'd1));
  a_sum_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(req_new && !hdr_taken) || (wr_req.beats != '0 && wr_req.beats <= 9'd16 &&
      wr_req.addr >= job_start &&
      req_end <= job_start + AXI_ADDR_W'(pushed_before) * AXI_ADDR_W'(BEAT_BYTES)));

  // Sum writes loaded and not yet answered
  logic [5:0] sums_open;
  logic [5:0] sums_open_now;
  logic       sum_answer;

  assign sum_answer = wr_rsp_valid && wr_rsp_ready && !hdr_rsp_valid;
  assign sums_open_now = sums_open + 6'(req_new && !hdr_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sums_open <= '0;
    else sums_open <= sums_open_now - 6'(sum_answer);
  end

  // The end mark of a job waits while pending is high, so every sum write must keep it high
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) sums_open_now == '0 || pending);
  a_sum_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !sum_answer || sums_open_now != '0);

endmodule
