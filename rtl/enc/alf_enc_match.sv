// Encoder bit-stream request table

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

  // An entry is freed no later than the input buffer of its job, so one entry per buffer is enough
  localparam int ENTRIES = NUM_BUFS;
  localparam int USED_W = $clog2(ENTRIES + 1);

  typedef struct packed {
    logic [BUF_W-1:0]     buffer;
    logic [CPL_IDX_W-1:0] cpl;
  } entry_t;

  entry_t                  job_entry;
  entry_t                  item_entry;
  entry_t                  ret_entry;
  logic   [    USED_W-1:0] entries_used;
  logic                    item_valid;
  logic                    fail_valid_all;
  logic                    item_data;
  logic                    item_first;
  logic                    item_last_good;
  logic   [BEAT_IDX_W-1:0] next_row;

  assign job_entry = '{buffer: job_buf, cpl: job_cpl};

  alf_stream_match #(
      .ENTRIES(ENTRIES),
      .DATA_W (BIT_BEAT_W),
      .ITEMS  (1),
      .LEN_W  (BEAT_CNT_W),
      .ENTRY_T(entry_t),
      .REQ_T  (REQ_T)
  ) u_match (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_valid),
      .job_qid       (job_qid),
      .job_tag       (job_tag),
      .job_entry     (job_entry),
      .job_room      (),
      .entries_used  (entries_used),
      .alloc_slot    (),
      .fill_valid    (job_valid),
      .fill_len      (job_beats),
      .fill_slot     (),
      .epoch         (epoch),
      .input_timeout (input_timeout),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req           (req),
      .s_tdata       (s_tdata),
      .s_tkeep       (1'b1),
      .s_tlast       (s_tlast),
      .s_tuser       (s_tuser),
      .s_tvalid      (s_tvalid),
      .s_tready      (s_tready),
      .run           (1'b1),
      .item_valid    (item_valid),
      .item_first    (item_first),
      .item_data     (item_data),
      .item_last_good(item_last_good),
      .item_end_fail (),
      .item_status   (),
      .item_beat     (wr_data),
      .item_count    (),
      .item_slot     (),
      .item_entry    (item_entry),
      .ret_valid     (fail_valid_all),
      .ret_ready     (1'b1),
      .ret_status    (fail_status),
      .ret_qid       (),
      .ret_entry     (ret_entry),
      .drop_event    (drop_event)
  );

  // Buffer write of an accepted data beat
  assign wr_valid = item_valid && item_data;
  assign wr_buf   = item_entry.buffer;
  assign wr_row   = item_first ? '0 : next_row;
  assign wr_first = item_first;
  assign wr_last  = item_last_good;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_row <= '0;
    else if (wr_valid) next_row <= wr_row + BEAT_IDX_W'(1);
  end

  // Report failed requests
  assign fail_valid = fail_valid_all && (fail_status != ST_OK);
  assign fail_buf   = ret_entry.buffer;
  assign fail_cpl   = ret_entry.cpl;

`ifndef SYNTHESIS
  a_table_bound :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> entries_used < USED_W'(NUM_BUFS));
  a_row_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_first |-> next_row != '0);
  a_beats_known :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_beats != '0);
`endif

endmodule
