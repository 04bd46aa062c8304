// Engine assignment tracking

module alf_sched_engines
  import alf_pkg::*;
  import alf_sched_pkg::*;
#(
    parameter int NUM_ENGINES = 4
) (
    input logic clk,
    // Assertions use rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [15:0] lead_time,
    input logic [NUM_ENGINES-1:0] eng_start,
    input logic [NUM_ENGINES-1:0] eng_done,
    input logic [NUM_ENGINES-1:0][TIME_W+3:0] eng_remaining,

    input logic                  assign_valid,
    input logic [           1:0] assign_engine,
    input logic [ENTRY_ID_W-1:0] assign_entry,
    input logic [   BOUND_W-1:0] assign_bound,
    input logic                  release_valid,
    input logic [           1:0] release_engine,
    input logic [ENTRY_ID_W-1:0] release_entry,

    output logic [NUM_ENGINES-1:0] eng_idle,
    output logic [NUM_ENGINES-1:0] eng_eligible
);

  localparam int JOBS_PER_ENGINE = 2;
  localparam int SUM_W = BOUND_W + 2;

  typedef struct packed {
    logic                  valid;
    logic [ENTRY_ID_W-1:0] entry;
    logic [BOUND_W-1:0]    bound;
  } waiting_t;

  logic [NUM_ENGINES-1:0][1:0] assigned;
  waiting_t [NUM_ENGINES-1:0][JOBS_PER_ENGINE-1:0] waiting;
  waiting_t [NUM_ENGINES-1:0][JOBS_PER_ENGINE-1:0] waiting_next;
  logic [NUM_ENGINES-1:0] push;
  logic [NUM_ENGINES-1:0] released;
  logic [NUM_ENGINES-1:0][SUM_W-1:0] remaining;

  // Not-started jobs, oldest in place 0
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      push[e] = assign_valid && (assign_engine == 2'(e));
      released[e] = release_valid && (release_engine == 2'(e));
      waiting_next[e] = waiting[e];

      // Remove a failed job by its entry, since it may fail before an older job starts
      if (released[e] && waiting_next[e][1].valid &&
          (waiting_next[e][1].entry == release_entry)) begin
        waiting_next[e][1] = '0;
      end else if (released[e] && waiting_next[e][0].valid &&
                   (waiting_next[e][0].entry == release_entry)) begin
        waiting_next[e][0] = waiting_next[e][1];
        waiting_next[e][1] = '0;
      end

      // Remove the oldest on a start
      if (eng_start[e]) begin
        waiting_next[e][0] = waiting_next[e][1];
        waiting_next[e][1] = '0;
      end

      // Append the new job
      if (push[e]) begin
        if (!waiting_next[e][0].valid) begin
          waiting_next[e][0] = '{valid: 1'b1, entry: assign_entry, bound: assign_bound};
        end else begin
          waiting_next[e][1] = '{valid: 1'b1, entry: assign_entry, bound: assign_bound};
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assigned <= '0;
      waiting  <= '0;
    end else begin
      waiting <= waiting_next;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        assigned[e] <= assigned[e] + 2'(push[e]) - 2'(eng_done[e]) - 2'(released[e]);
      end
    end
  end

  // Eligibility for the next dispatch, one cycle behind the counts
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      remaining[e] = SUM_W'(eng_remaining[e]) +
          (waiting[e][0].valid ? SUM_W'(waiting[e][0].bound) : '0) +
          (waiting[e][1].valid ? SUM_W'(waiting[e][1].bound) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_idle <= '0;
      eng_eligible <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        eng_idle[e] <= (assigned[e] == 2'd0);
        eng_eligible[e] <= (assigned[e] == 2'd0) ||
            ((assigned[e] == 2'd1) && (remaining[e] <= SUM_W'(lead_time)));
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine_checks
    logic released_here;
    logic failed_found;
    assign released_here = release_valid && (release_engine == 2'(e));
    assign failed_found = (waiting[e][0].valid && (waiting[e][0].entry == release_entry)) ||
        (waiting[e][1].valid && (waiting[e][1].entry == release_entry));

    a_assigned_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) assigned[e] <= 2'(JOBS_PER_ENGINE));
    a_push_room :
    assert property (@(posedge clk) disable iff (!rst_n)
                     push[e] |-> assigned[e] < 2'(JOBS_PER_ENGINE));
    a_no_release_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (2'(eng_done[e]) + 2'(released_here)) <= assigned[e])
    else $error("alf_sched_engines: engine %0d released with no job assigned", e);
    a_start_has_job :
    assert property (@(posedge clk) disable iff (!rst_n) eng_start[e] |-> waiting[e][0].valid)
    else $error("alf_sched_engines: engine %0d started with no job waiting", e);
    a_failure_not_started :
    assert property (@(posedge clk) disable iff (!rst_n) released_here |-> failed_found)
    else $error("alf_sched_engines: input failure for a job engine %0d has started", e);
    a_list_compact :
    assert property (@(posedge clk) disable iff (!rst_n)
                     waiting[e][1].valid |-> waiting[e][0].valid);
  end
  a_engine_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   assign_valid |-> 32'(assign_engine) < NUM_ENGINES);
`endif

endmodule
