// Report arbiter

module alf_sched_report
  import alf_pkg::*;
  import alf_sched_pkg::*;
#(
    parameter int NUM_REP = 5
) (
    input  logic                      clk,
    // Assertions use rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                      rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic        [NUM_REP-1:0] rep_valid,
    output logic        [NUM_REP-1:0] rep_ready,
    input  alf_report_t               rep        [NUM_REP],
    input  logic                      fail_valid,
    output logic                      fail_ready,
    input  alf_report_t               fail_report,

    output logic                               result_valid,
    output logic                               result_external,
    output logic              [ENTRY_ID_W-1:0] result_entry,
    output alf_sched_result_t                  result,
    output logic                               release_valid,
    output logic              [           1:0] release_engine,
    output logic              [ENTRY_ID_W-1:0] release_entry
);

  localparam int NUM_SOURCES = NUM_REP + 1;
  localparam int SOURCE_W = $clog2(NUM_SOURCES);

  logic [NUM_SOURCES-1:0] request;
  logic [NUM_SOURCES-1:0] grant;
  logic [SOURCE_W-1:0] next_source;
  logic [SOURCE_W-1:0] granted_source;
  logic enable_ready;
  alf_report_t granted;
  logic granted_external;
  alf_report_t stage;

  // Internal failures take the last source
  always_comb begin
    request = {fail_valid, rep_valid} & {NUM_SOURCES{enable_ready}};
  end

  // Round robin from the source after the last grant
  always_comb begin
    grant = '0;
    granted_source = '0;
    for (int step = NUM_SOURCES - 1; step >= 0; step--) begin
      int source;
      source = int'(next_source) + step;
      if (source >= NUM_SOURCES) source = source - NUM_SOURCES;
      if (request[source]) begin
        grant = '0;
        grant[source] = 1'b1;
        granted_source = SOURCE_W'(source);
      end
    end
    rep_ready  = grant[NUM_REP-1:0];
    fail_ready = grant[NUM_REP];
  end

  always_comb begin
    granted = fail_report;
    granted_external = 1'b0;
    for (int r = 0; r < NUM_REP; r++) begin
      if (grant[r]) begin
        granted = rep[r];
        granted_external = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_ready <= 1'b0;
      next_source <= '0;
      result_valid <= 1'b0;
      result_external <= 1'b0;
      stage <= '0;
    end else begin
      enable_ready <= 1'b1;
      result_valid <= |grant;
      if (|grant) begin
        next_source <= (32'(granted_source) == NUM_SOURCES - 1) ? '0 : granted_source + 1'b1;
        stage <= granted;
        result_external <= granted_external;
      end
    end
  end

  // Counts only travel with a decoded status
  always_comb begin
    result_entry  = {stage.qid, stage.rob_idx};
    result.status = stage.status;
    if (decoded_status(stage.status)) begin
      result.iterations = stage.iterations;
      result.clip_count = stage.clip_count;
      result.nonzero_count = stage.nonzero_count;
    end else begin
      result.iterations = '0;
      result.clip_count = '0;
      result.nonzero_count = '0;
    end
    release_valid  = result_valid && stage.engine_valid;
    release_engine = stage.engine;
    release_entry  = {stage.qid, stage.rob_idx};
  end

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_fail_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fail_valid && !fail_ready |=> fail_valid && $stable(
      fail_report
  ));
  // Compare against a registered copy, because Verilator samples an array element late in $stable
  for (genvar r = 0; r < NUM_REP; r++) begin : g_report_checks
    alf_report_t held;
    logic waiting;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held <= '0;
        waiting <= 1'b0;
      end else begin
        held <= rep[r];
        waiting <= rep_valid[r] && !rep_ready[r];
      end
    end
    a_report_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     waiting |-> rep_valid[r] && (rep[r] == held));
  end
`endif

endmodule
