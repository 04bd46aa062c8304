// Round-robin arbiter

module alf_axi_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] request,
    input  logic             take,
    output logic             grant_valid,
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_index
);

  logic [N-1:0] above_mask;
  logic [N-1:0] masked;
  logic [N-1:0] pick_from;

  assign masked = request & above_mask;
  assign pick_from = (masked != '0) ? masked : request;
  assign grant_valid = (request != '0);

  // Pick the lowest requester above the last grant, else the lowest one
  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (pick_from[i]) begin
        grant = '0;
        grant[i] = 1'b1;
        grant_index = IDX_W'(i);
      end
    end
  end

  // Move the priority past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_mask <= '1;
    end else if (take && grant_valid) begin
      for (int i = 0; i < N; i++) above_mask[i] <= (i > int'(grant_index));
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> $onehot(grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
`endif

endmodule
