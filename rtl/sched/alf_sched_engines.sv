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
    logic                  started;
    logic [ENTRY_ID_W-1:0] entry;
    logic [BOUND_W-1:0]    bound;
  } assignment_t;

  assignment_t [NUM_ENGINES-1:0][JOBS_PER_ENGINE-1:0] assigned;
  assignment_t [NUM_ENGINES-1:0][JOBS_PER_ENGINE-1:0] assigned_next;
  logic [NUM_ENGINES-1:0] push;
  logic [NUM_ENGINES-1:0] released;
  logic [NUM_ENGINES-1:0][JOBS_PER_ENGINE-1:0] named;
  logic [NUM_ENGINES-1:0][SUM_W-1:0] remaining;

  // Entries of each engine, oldest in place 0
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      push[e] = assign_valid && (assign_engine == 2'(e));
      released[e] = release_valid && (release_engine == 2'(e));
      for (int i = 0; i < JOBS_PER_ENGINE; i++) begin
        named[e][i] = released[e] && assigned[e][i].valid &&
            (assigned[e][i].entry == release_entry);
      end
      assigned_next[e] = assigned[e];

      // Remove the failed job by name. A start that was taken for it belongs to the other job,
      // because its report can arrive after the engine started the next block.
      if (named[e][0]) begin
        assigned_next[e][0] = assigned_next[e][1];
        assigned_next[e][1] = '0;
        if (assigned[e][0].started) assigned_next[e][0].started = assigned_next[e][0].valid;
      end else if (named[e][1]) begin
        assigned_next[e][1] = '0;
        if (assigned[e][1].started) assigned_next[e][0].started = 1'b1;
      end

      // Remove the finished block
      if (eng_done[e]) begin
        if (assigned_next[e][0].started) begin
          assigned_next[e][0] = assigned_next[e][1];
          assigned_next[e][1] = '0;
        end else if (assigned_next[e][1].started) begin
          assigned_next[e][1] = '0;
        end
      end

      // Mark the oldest job not started
      if (eng_start[e]) begin
        if (assigned_next[e][0].valid && !assigned_next[e][0].started) begin
          assigned_next[e][0].started = 1'b1;
        end else if (assigned_next[e][1].valid && !assigned_next[e][1].started) begin
          assigned_next[e][1].started = 1'b1;
        end
      end

      // Append the new job
      if (push[e]) begin
        if (!assigned_next[e][0].valid) begin
          assigned_next[e][0] = '{valid: 1'b1, started: 1'b0, entry: assign_entry, bound: assign_bound};
        end else begin
          assigned_next[e][1] = '{valid: 1'b1, started: 1'b0, entry: assign_entry, bound: assign_bound};
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) assigned <= '0;
    else assigned <= assigned_next;
  end

  // Eligibility for the next dispatch, one cycle behind the entries
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      remaining[e] = SUM_W'(eng_remaining[e]);
      for (int i = 0; i < JOBS_PER_ENGINE; i++) begin
        if (assigned[e][i].valid && !assigned[e][i].started) begin
          remaining[e] = remaining[e] + SUM_W'(assigned[e][i].bound);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_idle <= '0;
      eng_eligible <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        eng_idle[e] <= !assigned[e][0].valid;
        eng_eligible[e] <= !assigned[e][0].valid ||
            (!assigned[e][1].valid && (remaining[e] <= SUM_W'(lead_time)));
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine_checks
    logic waiting_any;
    logic started_any;
    assign waiting_any = (assigned[e][0].valid && !assigned[e][0].started) ||
        (assigned[e][1].valid && !assigned[e][1].started);
    assign started_any = assigned[e][0].started || assigned[e][1].started;

    a_list_compact :
    assert property (@(posedge clk) disable iff (!rst_n)
                     assigned[e][1].valid |-> assigned[e][0].valid);
    a_started_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (!assigned[e][0].started || assigned[e][0].valid) &&
                     (!assigned[e][1].started || assigned[e][1].valid));
    a_started_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
                     assigned[e][1].started |-> assigned[e][0].started);
    a_push_room :
    assert property (@(posedge clk) disable iff (!rst_n)
                     push[e] |-> !assigned[e][1].valid);
    a_start_has_job :
    assert property (@(posedge clk) disable iff (!rst_n) eng_start[e] |-> waiting_any)
    else $error("alf_sched_engines: engine %0d started with no job waiting", e);
    a_done_has_job :
    assert property (@(posedge clk) disable iff (!rst_n) eng_done[e] |-> started_any)
    else $error("alf_sched_engines: engine %0d finished with no job started", e);
    a_release_named :
    assert property (@(posedge clk) disable iff (!rst_n) released[e] |-> named[e] != '0)
    else $error("alf_sched_engines: report for a job not assigned to engine %0d", e);
    // An engine starts a block only after its last one is done, and only for a job that is
    // still assigned, so at most one entry is started and it is always the first.
    a_start_after_done :
    assert property (@(posedge clk) disable iff (!rst_n) eng_start[e] |-> !started_any)
    else $error("alf_sched_engines: engine %0d started a block before the last one was done", e);
    a_start_marks_first :
    assert property (@(posedge clk) disable iff (!rst_n) eng_start[e] |=> assigned[e][0].started)
    else $error("alf_sched_engines: engine %0d started a block with no job left to mark", e);
    a_second_not_started :
    assert property (@(posedge clk) disable iff (!rst_n) !assigned[e][1].started)
    else $error("alf_sched_engines: engine %0d has its second entry started", e);
    a_release_not_running :
    assert property (@(posedge clk) disable iff (!rst_n)
                     named[e][0] && assigned[e][0].started |-> assigned[e][1].valid &&
                     !assigned[e][1].started)
    else $error("alf_sched_engines: engine %0d reported a failure for its running block", e);
  end
  a_engine_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   assign_valid |-> 32'(assign_engine) < NUM_ENGINES);
`endif

endmodule
