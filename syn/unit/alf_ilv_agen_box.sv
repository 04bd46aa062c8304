// Address generator stand-in for engine timing

module alf_ilv_agen
  import alf_pkg::*;
#(
    parameter int NUM_LANES = 32,
    parameter int K_MAX = 8192,
    localparam int ROW_W = $clog2(K_MAX / NUM_LANES / 4),
    localparam int WIN_W = $clog2(NUM_LANES + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            setup_start,
    input  logic [      K_W-1:0]            k,
    input  logic [      P_W-1:0]            p,
    input  logic [          3:0][  P_W-1:0] s,
    input  logic [   CODE_W-1:0]            code,
    input  logic [JOB_WIN_W-1:0]            num_windows,
    input  logic [      K_W-1:0]            win_steps,
    output logic                            setup_done,
    output logic [    WIN_W-1:0]            windows,
    output logic [      K_W-1:0]            win_len,
    output logic [    WIN_W-1:0]            p_mod_m,
    input  logic                            hi_start,
    input  logic                            hi_d2,
    input  logic                            adv,
    output logic                            addr_valid,
    output logic [          3:0][      1:0] addr_cls,
    output logic [          3:0][ROW_W-1:0] addr_row,
    output logic [          3:0][WIN_W-1:0] addr_rot,
    output logic                            collision
);

  localparam int IN_W = $bits({setup_start, k, p, s, code, num_windows, win_steps, hi_start, hi_d2, adv});
  localparam int OUT_W = $bits(
      {setup_done, windows, win_len, p_mod_m, addr_valid, addr_cls, addr_row, addr_rot, collision}
  );

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk     (clk),
      .in_bits ({setup_start, k, p, s, code, num_windows, win_steps, hi_start, hi_d2, adv}),
      .out_bits(out_q)
  );

  assign {
    setup_done,
    windows,
    win_len,
    p_mod_m,
    addr_valid,
    addr_cls,
    addr_row,
    addr_rot,
    collision
  } = out_q;

endmodule
