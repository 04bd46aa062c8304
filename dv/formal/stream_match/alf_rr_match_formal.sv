// LLR-stream matcher proof harness

module alf_rr_match_formal
  import alf_pkg::*;
  import alf_front_pkg::*;
#(
    parameter int TIMEOUT_MAX = 6,
    parameter int SLACK = 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 job_valid,
    input alf_job_t                             job,
    input logic     [                      7:0] epoch,
    input logic     [                     23:0] input_timeout,
    input logic                                 req_ready,
    input logic     [LLR_PER_BEAT*LLR_IN_W-1:0] s_tdata,
    input logic     [         LLR_PER_BEAT-1:0] s_tkeep,
    input logic                                 s_tlast,
    input logic     [           2*REQ_ID_W-1:0] s_tuser,
    input logic                                 s_tvalid,
    input logic                                 run,
    input logic                                 job_room,
    input logic                                 rep_ready
);

  logic         job_ready;
  logic         req_valid;
  alf_in_req_t  req;
  logic         s_tready;
  logic         item_valid;
  alf_rr_item_t item;
  logic         job_push;
  alf_job_t     job_out;
  logic         rep_valid;
  alf_report_t  rep;
  logic         drop_event;

  alf_rr_match u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
      .epoch        (epoch),
      .input_timeout(input_timeout),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req          (req),
      .s_tdata      (s_tdata),
      .s_tkeep      (s_tkeep),
      .s_tlast      (s_tlast),
      .s_tuser      (s_tuser),
      .s_tvalid     (s_tvalid),
      .s_tready     (s_tready),
      .run          (run),
      .job_room     (job_room),
      .item_valid   (item_valid),
      .item         (item),
      .job_push     (job_push),
      .job_out      (job_out),
      .rep_valid    (rep_valid),
      .rep_ready    (rep_ready),
      .rep          (rep),
      .drop_event   (drop_event)
  );

  // Start in reset
  logic init_done = 1'b0;

  always_ff @(posedge clk) init_done <= 1'b1;

  always_comb begin
    if (!init_done) assume (!rst_n);
  end

  // Hold the timeout and the epoch, with room for jobs and reports downstream
  logic [23:0] last_timeout;
  logic [ 7:0] last_epoch;

  always_ff @(posedge clk) begin
    last_timeout <= input_timeout;
    last_epoch   <= epoch;
  end

  always_comb begin
    if (rst_n) begin
      assume (input_timeout != '0 && 32'(input_timeout) <= TIMEOUT_MAX);
      assume (job_room && rep_ready);
      if (init_done) assume (input_timeout == last_timeout && epoch == last_epoch);
    end
  end

  alf_match_progress_props #(
      .SLACK(SLACK)
  ) u_props (
      .clk          (clk),
      .rst_n        (rst_n),
      .input_timeout(input_timeout),
      .run          (run),
      .has_head     (u_dut.has_head),
      .head_beat    (u_dut.head_beat),
      .head_moves   (u_dut.head_moves)
  );

endmodule
