// Stream matcher progress property

module alf_match_progress_props #(
    // Cycles allowed past INPUT_TIMEOUT; the proofs show that one cycle less fails
    parameter int SLACK = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic [23:0] input_timeout,
    input logic        run,
    input logic        has_head,
    input logic        head_beat,
    input logic        head_moves
);

  localparam int WAIT_W = 26;

  // Cycles with a request outstanding and the items free to move in which its packet neither
  // moves nor ends
  logic [WAIT_W-1:0] quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= '0;
    else if (run && has_head && !head_beat && !head_moves) quiet <= quiet + 1'b1;
    else quiet <= '0;
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(quiet) <= 32'(input_timeout) + SLACK);

endmodule
