// Stream matcher progress and late-packet properties

module alf_stream_match_props
  import alf_pkg::*;
#(
    // Cycles past INPUT_TIMEOUT; the proof also shows that no slack fails
    parameter int SLACK = 1,
    parameter int ITEMS = LLR_PER_BEAT,
    parameter int LEN_W = 17,
    parameter int LATE_ENTRIES = 4,
    localparam int USER_W = REQ_USER_W
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [            23:0] input_timeout,
    input logic                    run,
    input logic                    req_valid,
    input logic                    req_ready,
    input logic                    item_valid,
    input logic                    item_last_good,
    input logic                    item_end_fail,
    input logic [             7:0] item_status,
    input logic [LATE_ENTRIES-1:0] late_valid,
    input logic [      USER_W-1:0] late_user     [LATE_ENTRIES],
    input logic                    late_start,
    input logic                    late_excused,
    input logic                    late_insert,
    input logic [LATE_ENTRIES-1:0] late_some,
    input logic [LATE_ENTRIES-1:0] late_long,
    input logic [       LEN_W-1:0] late_rest     [LATE_ENTRIES],
    input logic                    late_more,
    input logic [       LEN_W-1:0] late_left,
    input logic [      USER_W-1:0] beat_user,
    input logic                    beat_event,
    input logic                    beat_token,
    input logic                    packet_own,
    input logic                    drain_more,
    input logic                    match_head,
    input logic                    match_later
);

  localparam int OPEN_W = 6;
  localparam int WAIT_W = 26;
  localparam int BEATS_MAX = ((2 ** LEN_W) - 1 + ITEMS - 1) / ITEMS;
  localparam int EXCUSED_W = $clog2(BEATS_MAX + 2);
  localparam int KEPT_W = $clog2(LATE_ENTRIES + 1);
  localparam int LEN_MAX = (2 ** LEN_W) - 1;

  // Requests issued and not yet answered with their last item or a failure
  logic [OPEN_W-1:0] open;
  logic              answer;

  assign answer = item_valid && (item_last_good || item_end_fail);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open <= '0;
    else open <= open + OPEN_W'(req_valid && req_ready) - OPEN_W'(answer);
  end

  // Cycles with a request open, the items free to move, nothing sent and no excused late beat
  logic [WAIT_W-1:0] quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= '0;
    else if (open != '0 && run && !item_valid && !late_excused) quiet <= quiet + 1'b1;
    else quiet <= '0;
  end

  // Bound the count by the largest INPUT_TIMEOUT since it started. A value lowered below the
  // count fails the request with its next counted cycle, no later than the old value would.
  logic [23:0] limit_held;
  logic [23:0] limit;

  assign limit = (quiet != '0 && limit_held > input_timeout) ? limit_held : input_timeout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) limit_held <= '0;
    else limit_held <= limit;
  end

  // Count the excused beats of the late packet being drained
  logic [EXCUSED_W-1:0] excused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) excused <= '0;
    else if (late_start) excused <= EXCUSED_W'(late_excused);
    else if (late_excused && 32'(excused) <= BEATS_MAX) excused <= excused + 1'b1;
  end

  // Count kept failures since reset, up to the table size
  logic [KEPT_W-1:0] kept;
  logic              kept_failure;

  assign kept_failure = item_valid && item_end_fail &&
                        (item_status == ST_INPUT_TIMEOUT || item_status == ST_INPUT_LABEL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kept <= '0;
    else if (kept_failure && 32'(kept) < LATE_ENTRIES) kept <= kept + 1'b1;
  end

  // Find live entries, duplicates and the user of the last late packet
  logic [KEPT_W-1:0] live;
  logic              duplicate;
  logic              rest_out;
  logic              start_seen;
  logic [USER_W-1:0] start_user;
  logic              start_left;

  always_comb begin
    live = '0;
    duplicate = 1'b0;
    start_left = 1'b0;
    rest_out = 1'b0;
    for (int i = 0; i < LATE_ENTRIES; i++) begin
      live = live + KEPT_W'(late_valid[i]);
      if (late_valid[i] && late_long[i] &&
          (!late_some[i] || late_rest[i] == '0 || 32'(late_rest[i]) > LEN_MAX - ITEMS)) begin
        rest_out = 1'b1;
      end
      if (late_valid[i] && late_user[i] == start_user) start_left = 1'b1;
      for (int j = i + 1; j < LATE_ENTRIES; j++) begin
        if (late_valid[i] && late_valid[j] && late_user[i] == late_user[j]) duplicate = 1'b1;
      end
    end
  end

  // Find a beat that starts a packet and answers an outstanding request
  logic start_matched;

  assign start_matched = beat_event && !beat_token && !packet_own && !drain_more &&
                         (match_head || match_later);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_seen <= 1'b0;
    else start_seen <= late_start;
  end

  always_ff @(posedge clk) begin
    if (late_start) start_user <= beat_user;
  end

  a_answer_open :
  assert property (@(posedge clk) disable iff (!rst_n) !answer || open != '0);
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(quiet) <= 32'(limit) + SLACK);
  a_rest_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !rest_out);
  a_packet_left :
  assert property (@(posedge clk) disable iff (!rst_n) !late_more || (late_left != '0 &&
                   excused != '0 && 32'(excused) * ITEMS + 32'(late_left) <= LEN_MAX));
  a_excused_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(excused) <= BEATS_MAX);
  a_kept_failures :
  assert property (@(posedge clk) disable iff (!rst_n) live <= kept);
  a_kept_on_failure :
  assert property (@(posedge clk) disable iff (!rst_n) late_insert == kept_failure);
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate);
  a_removed_on_match :
  assert property (@(posedge clk) disable iff (!rst_n) !start_seen || !start_left);
  a_late_not_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) !late_start || !(match_head || match_later));
  a_owner_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !start_matched || (item_valid && !late_start));

endmodule
