// Stream matcher progress property

module alf_stream_match_props #(
    // Cycles past INPUT_TIMEOUT; the proof also shows that no slack fails
    parameter int SLACK = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic [23:0] input_timeout,
    input logic        run,
    input logic        req_valid,
    input logic        req_ready,
    input logic        item_valid,
    input logic        item_last_good,
    input logic        item_end_fail
);

  localparam int OPEN_W = 6;
  localparam int WAIT_W = 26;

  // Requests issued and not yet answered with their last item or a failure
  logic [OPEN_W-1:0] open;
  logic              answer;

  assign answer = item_valid && (item_last_good || item_end_fail);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open <= '0;
    else open <= open + OPEN_W'(req_valid && req_ready) - OPEN_W'(answer);
  end

  // Cycles with a request open, the items free to move and nothing sent
  logic [WAIT_W-1:0] quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= '0;
    else if (open != '0 && run && !item_valid) quiet <= quiet + 1'b1;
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

  a_answer_open :
  assert property (@(posedge clk) disable iff (!rst_n) !answer || open != '0);
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(quiet) <= 32'(limit) + SLACK);

endmodule
