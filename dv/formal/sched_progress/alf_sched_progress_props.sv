// Scheduler progress properties

module alf_sched_progress_props
  import alf_pkg::*;
  import alf_sched_pkg::*;
#(
    parameter int NUM_REP = 7,
    // Cycles from a ready head to its pick: three queues ahead, three cycles each, and two
    // cycles for the record write already under way
    parameter int PICK_BOUND = 3 * (NUM_QUEUES - 1) + 2,
    localparam int NUM_SOURCES = NUM_REP + 1,
    localparam int SOURCE_W = $clog2(NUM_SOURCES),
    localparam int WAIT_W = 5
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_QUEUES-1:0] ready_head,
    input logic                  pick,
    input logic [   QUEUE_W-1:0] pick_queue,
    input logic [   QUEUE_W-1:0] next_queue,
    input logic                  write_valid,
    input logic                  record_in_ready,
    input logic                  wr_req_valid,
    input logic                  wr_req_ready,
    input logic                  wr_dat_valid,
    input logic                  wr_dat_ready,

    input logic [ NUM_REP-1:0] rep_valid,
    input logic [ NUM_REP-1:0] rep_ready,
    input logic                fail_valid,
    input logic                fail_ready,
    input logic                report_enable,
    input logic [SOURCE_W-1:0] next_source
);

  // Record path stalled by the write channel or a full record queue
  logic stall;

  assign stall = (wr_req_valid && !wr_req_ready) || (wr_dat_valid && !wr_dat_ready) ||
      !record_in_ready;

  // Cycles each ready head has waited since the last stall
  logic [NUM_QUEUES-1:0][WAIT_W-1:0] head_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_wait <= '0;
    else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (ready_head[q] && !(pick && pick_queue == QUEUE_W'(q)) && !stall)
          head_wait[q] <= head_wait[q] + 1'b1;
        else head_wait[q] <= '0;
      end
    end
  end

  // Cycles before the record stage can pick again
  logic [1:0] busy_cycles;

  assign busy_cycles = write_valid ? 2'd2 : (wr_req_valid || wr_dat_valid) ? 2'd1 : 2'd0;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [QUEUE_W-1:0] ahead;

    assign ahead = QUEUE_W'(q) - next_queue;

    a_head_picked :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(head_wait[q]) <= PICK_BOUND);
    a_head_budget :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ready_head[q] || 32'(head_wait[q]) + 32'(busy_cycles) + 3 * 32'(ahead) <= PICK_BOUND);
  end

  a_record_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_valid || (!wr_req_valid && !wr_dat_valid));

  // Cycles each offered report has waited for the round robin
  logic [NUM_SOURCES-1:0] offered;
  logic [NUM_SOURCES-1:0] taken;
  logic [NUM_SOURCES-1:0][WAIT_W-1:0] report_wait;

  assign offered = {fail_valid, rep_valid};
  assign taken   = {fail_ready, rep_ready};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) report_wait <= '0;
    else begin
      for (int r = 0; r < NUM_SOURCES; r++) begin
        if (offered[r] && !taken[r] && report_enable) report_wait[r] <= report_wait[r] + 1'b1;
        else report_wait[r] <= '0;
      end
    end
  end

  for (genvar r = 0; r < NUM_SOURCES; r++) begin : g_source
    logic [SOURCE_W:0] ahead;

    assign ahead = (32'(next_source) <= r) ? (SOURCE_W + 1)'(r - 32'(next_source)) :
        (SOURCE_W + 1)'(r + NUM_SOURCES - 32'(next_source));

    a_report_taken :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(report_wait[r]) <= NUM_SOURCES - 1);
    a_report_budget :
    assert property (@(posedge clk) disable iff (!rst_n)
        !offered[r] || !report_enable || 32'(report_wait[r]) + 32'(ahead) <= NUM_SOURCES - 1);
  end

  a_next_source :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(next_source) < NUM_SOURCES);

endmodule
