// Burst splitter of one memory client

module alf_axi_splitter
  import alf_pkg::*;
#(
    parameter type mem_req_t = alf_mem_req_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      accept_en,
    input  logic                      req_valid,
    output logic                      req_ready,
    input  mem_req_t                  req,
    output logic                      burst_valid,
    output logic     [AXI_ADDR_W-1:0] burst_addr,
    output logic     [           3:0] burst_len,
    output logic                      burst_final,
    input  logic                      burst_take
);

  localparam int PAGE_LSB = 12;
  localparam int BEAT_LSB = 6;
  localparam int PAGE_W = AXI_ADDR_W - PAGE_LSB;
  localparam int IDX_W = PAGE_LSB - BEAT_LSB;
  localparam int BURST_MAX = 16;
  localparam int PAGE_BEATS = 1 << IDX_W;

  logic                   active;
  logic [     PAGE_W-1:0] page;
  logic [      IDX_W-1:0] beat_index;
  logic [MAX_BEATS_W-1:0] remaining;
  logic [        IDX_W:0] to_boundary;
  logic [        IDX_W:0] beats_now;
  logic [        IDX_W:0] index_next;

  assign req_ready = accept_en && !active;

  // Size the next burst
  always_comb begin
    to_boundary = (IDX_W + 1)'(PAGE_BEATS) - {1'b0, beat_index};
    beats_now   = (IDX_W + 1)'(BURST_MAX);
    if (to_boundary < beats_now) beats_now = to_boundary;
    if (remaining < MAX_BEATS_W'(beats_now)) beats_now = (IDX_W + 1)'(remaining);
  end

  assign index_next  = {1'b0, beat_index} + beats_now;

  assign burst_valid = active;
  assign burst_addr  = {page, beat_index, BEAT_LSB'(0)};
  assign burst_len   = 4'(beats_now - 1'b1);
  assign burst_final = (remaining == MAX_BEATS_W'(beats_now));

  // Walk the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      page <= '0;
      beat_index <= '0;
      remaining <= '0;
    end else if (req_valid && req_ready) begin
      active <= 1'b1;
      page <= req.addr[AXI_ADDR_W-1:PAGE_LSB];
      beat_index <= req.addr[PAGE_LSB-1:BEAT_LSB];
      remaining <= req.beats;
    end else if (burst_take && active) begin
      active <= !burst_final;
      beat_index <= index_next[IDX_W-1:0];
      remaining <= remaining - MAX_BEATS_W'(beats_now);
      if (index_next[IDX_W]) page <= page + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && req_ready |-> req.addr[BEAT_LSB-1:0] == '0);
  a_req_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && req_ready |-> req.beats != '0 && req.beats <= 9'd256);
  a_take_active :
  assert property (@(posedge clk) disable iff (!rst_n) burst_take |-> active);
  a_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
                   active |-> 32'(beat_index) + 32'(burst_len) < PAGE_BEATS);
`endif

endmodule
