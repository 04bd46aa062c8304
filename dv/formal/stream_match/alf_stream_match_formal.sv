// Stream matcher proof harness

module alf_stream_match_formal
  import alf_pkg::*;
#(
    parameter int ENTRIES = 2,
    parameter int ITEMS = 2,
    parameter int DATA_W = 2 * ITEMS,
    parameter int LEN_W = 4,
    parameter int LATE_ENTRIES = 4,
    parameter int TIMEOUT_MAX = 6,
    localparam int SLOT_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int USED_W = $clog2(ENTRIES + 1),
    localparam int ITEM_CNT_W = $clog2(ITEMS + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  job_valid,
    input logic [   QUEUE_W-1:0] job_qid,
    input logic [     TAG_W-1:0] job_tag,
    input logic                  fill_valid,
    input logic [     LEN_W-1:0] fill_len,
    input logic [           7:0] epoch,
    input logic [          23:0] input_timeout,
    input logic                  req_ready,
    input logic [    DATA_W-1:0] s_tdata,
    input logic [     ITEMS-1:0] s_tkeep,
    input logic                  s_tlast,
    input logic [REQ_USER_W-1:0] s_tuser,
    input logic                  s_tvalid,
    input logic                  run
);

  logic                         job_room;
  logic        [    USED_W-1:0] entries_used;
  logic        [    SLOT_W-1:0] alloc_slot;
  logic        [    SLOT_W-1:0] fill_slot;
  logic                         req_valid;
  alf_in_req_t                  req;
  logic                         s_tready;
  logic                         item_valid;
  logic                         item_first;
  logic                         item_data;
  logic                         item_last_good;
  logic                         item_end_fail;
  logic        [           7:0] item_status;
  logic        [    DATA_W-1:0] item_beat;
  logic        [ITEM_CNT_W-1:0] item_count;
  logic        [    SLOT_W-1:0] item_slot;
  logic                         item_entry;
  logic                         ret_valid;
  logic        [           7:0] ret_status;
  logic        [   QUEUE_W-1:0] ret_qid;
  logic                         ret_entry;
  logic                         drop_event;

  alf_stream_match #(
      .ENTRIES     (ENTRIES),
      .DATA_W      (DATA_W),
      .ITEMS       (ITEMS),
      .LEN_W       (LEN_W),
      .LATE_ENTRIES(LATE_ENTRIES)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_valid),
      .job_qid       (job_qid),
      .job_tag       (job_tag),
      .job_entry     (1'b0),
      .job_room      (job_room),
      .entries_used  (entries_used),
      .alloc_slot    (alloc_slot),
      .fill_valid    (fill_valid),
      .fill_len      (fill_len),
      .fill_slot     (fill_slot),
      .epoch         (epoch),
      .input_timeout (input_timeout),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req           (req),
      .s_tdata       (s_tdata),
      .s_tkeep       (s_tkeep),
      .s_tlast       (s_tlast),
      .s_tuser       (s_tuser),
      .s_tvalid      (s_tvalid),
      .s_tready      (s_tready),
      .run           (run),
      .item_valid    (item_valid),
      .item_first    (item_first),
      .item_data     (item_data),
      .item_last_good(item_last_good),
      .item_end_fail (item_end_fail),
      .item_status   (item_status),
      .item_beat     (item_beat),
      .item_count    (item_count),
      .item_slot     (item_slot),
      .item_entry    (item_entry),
      .ret_valid     (ret_valid),
      .ret_ready     (1'b1),
      .ret_status    (ret_status),
      .ret_qid       (ret_qid),
      .ret_entry     (ret_entry),
      .drop_event    (drop_event)
  );

  // Start in reset
  logic init_done = 1'b0;

  always_ff @(posedge clk) init_done <= 1'b1;

  always_comb begin
    if (!init_done) assume (!rst_n);
  end

  // Jobs only with room, each length given once after its job, a fixed timeout and epoch
  logic [USED_W:0] unfilled;
  logic [23:0] last_timeout;
  logic [7:0] last_epoch;

  always_ff @(posedge clk) begin
    last_timeout <= input_timeout;
    last_epoch   <= epoch;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unfilled <= '0;
    else unfilled <= unfilled + (USED_W + 1)'(job_valid) - (USED_W + 1)'(fill_valid);
  end

  always_comb begin
    if (rst_n) begin
      assume (input_timeout != '0 && 32'(input_timeout) <= TIMEOUT_MAX);
      if (init_done) assume (input_timeout == last_timeout && epoch == last_epoch);
      if (job_valid) assume (entries_used < USED_W'(ENTRIES));
      if (fill_valid) assume (unfilled != '0 && fill_len != '0);
    end
  end

  alf_stream_match_props #(
      .ITEMS       (ITEMS),
      .LEN_W       (LEN_W),
      .LATE_ENTRIES(LATE_ENTRIES)
  ) u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .input_timeout (input_timeout),
      .run           (run),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .item_valid    (item_valid),
      .item_last_good(item_last_good),
      .item_end_fail (item_end_fail),
      .item_status   (item_status),
      .late_valid    (u_dut.late_valid),
      .late_user     (u_dut.late_user),
      .late_start    (u_dut.late_start),
      .late_excused  (u_dut.late_excused),
      .late_insert   (u_dut.late_insert),
      .late_some     (u_dut.late_some),
      .late_long     (u_dut.late_long),
      .late_rest     (u_dut.late_rest),
      .late_more     (u_dut.late_more),
      .late_left     (u_dut.late_left),
      .beat_user     (u_dut.front.user),
      .beat_event    (u_dut.beat_event),
      .beat_token    (u_dut.front.token),
      .packet_own    (u_dut.pkt_own),
      .drain_more    (u_dut.drain_more),
      .match_head    (u_dut.match_head),
      .match_later   (u_dut.match_later)
  );

endmodule
