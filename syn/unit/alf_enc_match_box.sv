// Bit-stream matcher stand-in for encoder timing

module alf_enc_match
  import alf_pkg::*;
  import alf_enc_pkg::*;
#(
    parameter type REQ_T = alf_in_req_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  job_valid,
    input  logic [     BUF_W-1:0] job_buf,
    input  logic [ CPL_IDX_W-1:0] job_cpl,
    input  logic [   QUEUE_W-1:0] job_qid,
    input  logic [     TAG_W-1:0] job_tag,
    input  logic [BEAT_CNT_W-1:0] job_beats,
    input  logic [           7:0] epoch,
    input  logic [          23:0] input_timeout,
    output logic                  req_valid,
    input  logic                  req_ready,
    output REQ_T                  req,
    input  logic [BIT_BEAT_W-1:0] s_tdata,
    input  logic                  s_tlast,
    input  logic [REQ_USER_W-1:0] s_tuser,
    input  logic                  s_tvalid,
    output logic                  s_tready,
    output logic                  wr_valid,
    output logic [     BUF_W-1:0] wr_buf,
    output logic [BEAT_IDX_W-1:0] wr_row,
    output logic [BIT_BEAT_W-1:0] wr_data,
    output logic                  wr_first,
    output logic                  wr_last,
    output logic                  fail_valid,
    output logic [     BUF_W-1:0] fail_buf,
    output logic [ CPL_IDX_W-1:0] fail_cpl,
    output logic [           7:0] fail_status,
    output logic                  drop_event
);

  localparam int IN_W = $bits(
      {
        job_valid,
        job_buf,
        job_cpl,
        job_qid,
        job_tag,
        job_beats,
        epoch,
        input_timeout,
        req_ready,
        s_tdata,
        s_tlast,
        s_tuser,
        s_tvalid
      }
  );
  localparam int OUT_W = $bits(
      {
        req_valid,
        req,
        s_tready,
        wr_valid,
        wr_buf,
        wr_row,
        wr_data,
        wr_first,
        wr_last,
        fail_valid,
        fail_buf,
        fail_cpl,
        fail_status,
        drop_event
      }
  );

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk(clk),
      .in_bits({
        job_valid,
        job_buf,
        job_cpl,
        job_qid,
        job_tag,
        job_beats,
        epoch,
        input_timeout,
        req_ready,
        s_tdata,
        s_tlast,
        s_tuser,
        s_tvalid
      }),
      .out_bits(out_q)
  );

  assign {
    req_valid,
    req,
    s_tready,
    wr_valid,
    wr_buf,
    wr_row,
    wr_data,
    wr_first,
    wr_last,
    fail_valid,
    fail_buf,
    fail_cpl,
    fail_status,
    drop_event
  } = out_q;

endmodule
