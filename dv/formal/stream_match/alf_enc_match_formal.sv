// Bit-stream matcher proof harness

module alf_enc_match_formal
  import alf_pkg::*;
  import alf_enc_pkg::*;
#(
    parameter int TIMEOUT_MAX = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  job_valid,
    input logic [     BUF_W-1:0] job_buf,
    input logic [ CPL_IDX_W-1:0] job_cpl,
    input logic [   QUEUE_W-1:0] job_qid,
    input logic [     TAG_W-1:0] job_tag,
    input logic [BEAT_CNT_W-1:0] job_beats,
    input logic [           7:0] epoch,
    input logic [          23:0] input_timeout,
    input logic                  req_ready,
    input logic [BIT_BEAT_W-1:0] s_tdata,
    input logic                  s_tlast,
    input logic [2*REQ_ID_W-1:0] s_tuser,
    input logic                  s_tvalid
);

  logic                         job_ready;
  logic                         req_valid;
  alf_in_req_t                  req;
  logic                         s_tready;
  logic                         wr_valid;
  logic        [     BUF_W-1:0] wr_buf;
  logic        [BEAT_IDX_W-1:0] wr_row;
  logic        [BIT_BEAT_W-1:0] wr_data;
  logic                         wr_first;
  logic                         wr_last;
  logic                         fail_valid;
  logic        [     BUF_W-1:0] fail_buf;
  logic        [ CPL_IDX_W-1:0] fail_cpl;
  logic        [           7:0] fail_status;
  logic                         drop_event;

  alf_enc_match u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_buf      (job_buf),
      .job_cpl      (job_cpl),
      .job_qid      (job_qid),
      .job_tag      (job_tag),
      .job_beats    (job_beats),
      .epoch        (epoch),
      .input_timeout(input_timeout),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req          (req),
      .s_tdata      (s_tdata),
      .s_tlast      (s_tlast),
      .s_tuser      (s_tuser),
      .s_tvalid     (s_tvalid),
      .s_tready     (s_tready),
      .wr_valid     (wr_valid),
      .wr_buf       (wr_buf),
      .wr_row       (wr_row),
      .wr_data      (wr_data),
      .wr_first     (wr_first),
      .wr_last      (wr_last),
      .fail_valid   (fail_valid),
      .fail_buf     (fail_buf),
      .fail_cpl     (fail_cpl),
      .fail_status  (fail_status),
      .drop_event   (drop_event)
  );

  // Start in reset
  logic init_done = 1'b0;

  always_ff @(posedge clk) init_done <= 1'b1;

  always_comb begin
    if (!init_done) assume (!rst_n);
  end

  // Hold the timeout and the epoch, and give every job at least one beat
  logic [23:0] last_timeout;
  logic [ 7:0] last_epoch;

  always_ff @(posedge clk) begin
    last_timeout <= input_timeout;
    last_epoch   <= epoch;
  end

  always_comb begin
    if (rst_n) begin
      assume (input_timeout != '0 && 32'(input_timeout) <= TIMEOUT_MAX);
      if (init_done) assume (input_timeout == last_timeout && epoch == last_epoch);
      if (job_valid) assume (job_beats != '0);
    end
  end

  alf_match_progress_props u_props (
      .clk          (clk),
      .rst_n        (rst_n),
      .input_timeout(input_timeout),
      .run          (1'b1),
      .has_head     (u_dut.has_head),
      .head_beat    (u_dut.head_beat),
      .head_moves   (u_dut.head_moves)
  );

endmodule
