// Clock and reset bundle

interface alf_ctl_if (
    input logic clk
);
  logic rst_n;

endinterface
