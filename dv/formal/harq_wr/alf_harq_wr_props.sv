// HARQ write path properties

module alf_harq_wr_props
  import alf_pkg::*;
#(
    parameter int SRC_BEATS_W = 10,
    localparam int DEPTH = 16,
    localparam int CNT_W = $clog2(DEPTH + 1),
    localparam int BEAT_BYTES = AXI_DATA_W / 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           hdr_req_valid,
    input logic                           hdr_req_ready,
    input logic         [ AXI_ADDR_W-1:0] hdr_req_addr,
    input logic                           hdr_rsp_valid,
    input logic         [ AXI_ADDR_W-1:0] job_addr,
    input logic         [SRC_BEATS_W-1:0] job_total,
    input logic                           outcome_valid,
    input logic                           wr_req_valid,
    input logic                           wr_req_ready,
    input alf_mem_req_t                   wr_req,
    input logic                           wr_rsp_valid,
    input logic                           wr_rsp_ready
);

  // Previous cycle of the request port and of the job inputs
  logic                  req_waiting;
  logic                  hdr_taken;
  logic [AXI_ADDR_W-1:0] hdr_addr_taken;
  logic [AXI_ADDR_W-1:0] job_start;
  logic [AXI_ADDR_W-1:0] job_end;
  logic                  req_new;
  logic                  req_hdr;
  logic                  req_closes;
  logic [AXI_ADDR_W-1:0] req_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_waiting <= 1'b0;
      hdr_taken <= 1'b0;
      hdr_addr_taken <= '0;
      job_start <= '0;
      job_end <= '0;
    end else begin
      req_waiting <= wr_req_valid && !wr_req_ready;
      hdr_taken <= hdr_req_valid && hdr_req_ready;
      hdr_addr_taken <= hdr_req_addr;
      job_start <= job_addr;
      job_end <= job_addr + AXI_ADDR_W'(job_total) * AXI_ADDR_W'(BEAT_BYTES);
    end
  end

  // A request the register has just loaded, and whether it ends its job's sums
  assign req_new = wr_req_valid && !req_waiting;
  assign req_hdr = hdr_taken;
  assign req_end = wr_req.addr + AXI_ADDR_W'(wr_req.beats) * AXI_ADDR_W'(BEAT_BYTES);
  assign req_closes = !req_hdr && (req_end == job_end);

  // Header writes are one beat at the header address, sum writes stay inside the job's sums
  a_hdr_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(req_new && req_hdr) || (wr_req.addr == hdr_addr_taken && wr_req.beats == 9'd1));
  a_sum_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(req_new && !req_hdr) || (wr_req.beats != '0 && wr_req.beats <= 9'd16 &&
      wr_req.addr >= job_start && req_end <= job_end));

  // Sum writes end on a 1 KB boundary at the latest, so the master never splits them at 4 KB
  a_sum_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(req_new && !req_hdr) || (32'(wr_req.addr[9:6]) + 32'(wr_req.beats) <= 16));

  // Requests in flight, in order, each marked when it closes its job's sums
  logic [DEPTH-1:0] closes;
  logic [DEPTH-1:0] headers;
  logic [CNT_W-1:0] open;
  logic             req_fire;
  logic             rsp_fire;
  logic             req_closes_held;
  logic             req_hdr_held;

  assign req_fire = wr_req_valid && wr_req_ready;
  assign rsp_fire = wr_rsp_valid && wr_rsp_ready;

  // Keep the marks of a request while it waits in the register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_closes_held <= 1'b0;
      req_hdr_held <= 1'b0;
    end else if (req_new) begin
      req_closes_held <= req_closes;
      req_hdr_held <= req_hdr;
    end
  end

  logic mark_closes;
  logic mark_hdr;

  assign mark_closes = req_new ? req_closes : req_closes_held;
  assign mark_hdr = req_new ? req_hdr : req_hdr_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closes <= '0;
      headers <= '0;
      open <= '0;
    end else begin
      logic [DEPTH-1:0] next_closes;
      logic [DEPTH-1:0] next_headers;
      logic [CNT_W-1:0] next_open;
      next_closes = closes;
      next_headers = headers;
      next_open = open;
      if (rsp_fire) begin
        next_closes = next_closes >> 1;
        next_headers = next_headers >> 1;
        next_open = next_open - 1'b1;
      end
      if (req_fire) begin
        next_closes[next_open[$clog2(DEPTH)-1:0]] = mark_closes;
        next_headers[next_open[$clog2(DEPTH)-1:0]] = mark_hdr;
        next_open = next_open + 1'b1;
      end
      closes <= next_closes;
      headers <= next_headers;
      open <= next_open;
    end
  end

  // The store outcome comes with the response to the request that closes the job's sums, so every
  // earlier sum write of the job has been answered
  a_outcome_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rsp_fire || (outcome_valid == (!headers[0] && closes[0]) && hdr_rsp_valid == headers[0]));
  a_rsp_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!rsp_fire || open != '0) && open <= CNT_W'(DEPTH));

endmodule
