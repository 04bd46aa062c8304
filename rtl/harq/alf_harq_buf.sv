// HARQ beat buffer

module alf_harq_buf #(
    parameter  int WIDTH = 512,
    parameter  int DEPTH = 256,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    input  logic             commit,
    input  logic [CNT_W-1:0] commit_beats,
    input  logic             rewind,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [CNT_W-1:0] used,
    output logic [CNT_W-1:0] uncommitted
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PTR_W = ADDR_W + 1;
  localparam int STAGE_DEPTH = 2;
  localparam int STAGE_W = $clog2(STAGE_DEPTH + 1);

  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] commit_ptr;
  logic [  PTR_W-1:0] read_ptr;
  logic [  PTR_W-1:0] out_ptr;
  logic               read_issue;
  logic               read_pending;
  logic [  WIDTH-1:0] read_data;
  logic               stage_ready;
  logic [STAGE_W-1:0] stage_count;
  logic               pop;

  assign pop = out_valid && out_ready;
  assign used = CNT_W'(write_ptr - out_ptr);
  assign uncommitted = CNT_W'(write_ptr - commit_ptr);

  // Read committed beats ahead into the output stage
  assign read_issue  = (read_ptr != commit_ptr) &&
      (32'(stage_count) + 32'(read_pending) < STAGE_DEPTH + 32'(pop));

  alf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .re   (read_issue),
      .raddr(read_ptr[ADDR_W-1:0]),
      .rdata(read_data),
      .we   (push),
      .waddr(write_ptr[ADDR_W-1:0]),
      .wdata(push_data)
  );

  alf_fifo #(
      .T    (logic [WIDTH-1:0]),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (stage_ready),
      .in_data  (read_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (stage_count)
  );

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      commit_ptr <= '0;
      read_ptr <= '0;
      out_ptr <= '0;
      read_pending <= 1'b0;
    end else begin
      if (rewind) write_ptr <= commit_ptr;
      else if (push) write_ptr <= write_ptr + PTR_W'(1);
      if (commit) commit_ptr <= commit_ptr + PTR_W'(commit_beats);
      if (read_issue) read_ptr <= read_ptr + PTR_W'(1);
      if (pop) out_ptr <= out_ptr + PTR_W'(1);
      read_pending <= read_issue;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(used) < DEPTH);
  a_commit_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit |-> 32'(commit_beats) <= 32'(uncommitted) + 32'(push) && !rewind);
  a_rewind_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rewind |-> !push);
  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> stage_ready);
  a_pow2 :
  assert property (@(posedge clk) (DEPTH & (DEPTH - 1)) == 0);
`endif

endmodule
