// 64-bit event counter with a read shadow

module alf_stats_counter #(
    parameter int ADD_W = 1
) (
    input  logic             clk,
    // Assertions use rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic             clear,
    input  logic [ADD_W-1:0] add,
    input  logic             snap,
    output logic [     31:0] low,
    output logic [     31:0] shadow
);

  logic [31:0] low_base;
  logic [32:0] low_sum;
  logic        carry;
  logic [31:0] high;
  logic [31:0] high_next;

  // Add into the low word and pass its carry to the high word one cycle later, so no path
  // carries through more than 32 bits. The counter's value is {high + carry, low}.
  assign low_base  = clear ? 32'd0 : low;
  assign low_sum   = {1'b0, low_base} + 33'(add);
  assign high_next = high + 32'(carry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low <= '0;
      carry <= 1'b0;
      high <= '0;
    end else begin
      low <= low_sum[31:0];
      carry <= low_sum[32];
      high <= clear ? 32'd0 : high_next;
    end
  end

  // Copy the high word that belongs to the low word being read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow <= '0;
    else if (snap) shadow <= high_next;
  end

`ifndef SYNTHESIS
  a_add_fits :
  assert property (@(posedge clk) disable iff (!rst_n) ADD_W <= 32);
  a_clear_drops_carry :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !carry);
`endif

endmodule
