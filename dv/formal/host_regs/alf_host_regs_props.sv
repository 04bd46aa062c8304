// Host register port properties

module alf_host_regs_props
  import alf_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic                   aw_held,
    input logic                   w_held,
    input logic                   ar_held
);

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  // Requests taken and not yet answered, and cycles spent waiting for the answer
  logic [1:0] aw_open;
  logic [1:0] w_open;
  logic [1:0] ar_open;
  logic [1:0] write_wait;
  logic [1:0] read_wait;
  logic b_waiting;
  logic r_waiting;
  logic [1:0] b_held;
  logic [AXIL_DATA_W+1:0] r_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= '0;
      w_open <= '0;
      ar_open <= '0;
      write_wait <= '0;
      read_wait <= '0;
      b_waiting <= 1'b0;
      r_waiting <= 1'b0;
      b_held <= '0;
      r_held <= '0;
    end else begin
      aw_open <= aw_open + 2'(aw_fire) - 2'(b_fire);
      w_open <= w_open + 2'(w_fire) - 2'(b_fire);
      ar_open <= ar_open + 2'(ar_fire) - 2'(r_fire);
      write_wait <= (aw_open != '0 && w_open != '0 && !s_axil_bvalid) ? write_wait + 2'd1 : '0;
      read_wait <= (ar_open != '0 && !s_axil_rvalid) ? read_wait + 2'd1 : '0;
      b_waiting <= s_axil_bvalid && !s_axil_bready;
      r_waiting <= s_axil_rvalid && !s_axil_rready;
      b_held <= s_axil_bresp;
      r_held <= {s_axil_rdata, s_axil_rresp};
    end
  end

  // Responses held until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !b_waiting || (s_axil_bvalid && s_axil_bresp == b_held));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !r_waiting || (s_axil_rvalid && {s_axil_rdata, s_axil_rresp} == r_held));

  // One response for each address and data pair, and one for each read
  a_write_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_open <= 2'd1 && w_open <= 2'd1 && (!s_axil_bvalid || (aw_open == 2'd1 && w_open == 2'd1)));
  a_read_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_open <= 2'd1 && (!s_axil_rvalid || ar_open == 2'd1));

  // Answer within one cycle of the complete request
  a_write_answered :
  assert property (@(posedge clk) disable iff (!rst_n) write_wait <= 2'd1);
  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) read_wait <= 2'd1);

  // Holding registers against the open counts
  a_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_held == (aw_open == 2'd1 && !s_axil_bvalid) && w_held == (w_open == 2'd1 && !s_axil_bvalid) &&
      ar_held == (ar_open == 2'd1 && !s_axil_rvalid) && (write_wait == '0 || s_axil_bvalid) && (read_wait == '0 || s_axil_rvalid));

endmodule
