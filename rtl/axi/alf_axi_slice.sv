// Two-entry register slice

module alf_axi_slice #(
    parameter type T = logic [7:0]
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  T     skid_data;
  logic skid_valid;
  logic push;

  assign in_ready = !skid_valid;
  assign push = in_valid && in_ready;

  // Valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (!out_valid || out_ready) begin
      out_valid  <= skid_valid || push;
      skid_valid <= 1'b0;
    end else if (push) begin
      skid_valid <= 1'b1;
    end
  end

  // Payload
  always_ff @(posedge clk) begin
    if (!out_valid || out_ready) begin
      if (skid_valid) out_data <= skid_data;
      else if (push) out_data <= in_data;
    end else if (push) begin
      skid_data <= in_data;
    end
  end

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_skid_only_when_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid);
`endif

endmodule
