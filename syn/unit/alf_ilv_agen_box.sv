// Address generator stand-in for engine timing

module alf_ilv_agen
  import alf_pkg::*;
#(
    parameter int NUM_LANES = 32,
    parameter int K_MAX = 8192,
    localparam int ROW_W = $clog2(K_MAX / NUM_LANES / 4),
    localparam int WIN_W = $clog2(NUM_LANES + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        setup_start,
    input  logic [  K_W-1:0]            k,
    input  logic [  P_W-1:0]            p,
    input  logic [      3:0][  P_W-1:0] s,
    output logic                        setup_done,
    output logic [WIN_W-1:0]            windows,
    output logic [  K_W-1:0]            win_len,
    output logic [WIN_W-1:0]            p_mod_m,
    input  logic                        hi_start,
    input  logic                        hi_d2,
    input  logic                        adv,
    output logic                        addr_valid,
    output logic [      3:0][      1:0] addr_cls,
    output logic [      3:0][ROW_W-1:0] addr_row,
    output logic [      3:0][WIN_W-1:0] addr_rot,
    output logic                        collision
);

  localparam int IN_W = $bits({setup_start, k, p, s, hi_start, hi_d2, adv});
  localparam int OUT_W = $bits(
      {setup_done, windows, win_len, p_mod_m, addr_valid, addr_cls, addr_row, addr_rot, collision}
  );
  localparam int FOLD_W = IN_W > OUT_W ? IN_W : OUT_W;

  logic [ IN_W-1:0] in_q;
  logic [OUT_W-1:0] out_q;
  logic [OUT_W-1:0] folded;

  // Register every input
  always_ff @(posedge clk) begin
    in_q <= {setup_start, k, p, s, hi_start, hi_d2, adv};
  end

  // Fold the registered inputs onto the output width. Each output also takes its neighbour, so that
  // no output register is constant or a copy of another and the logic behind it is kept.
  always_comb begin
    for (int o = 0; o < OUT_W; o++) folded[o] = out_q[(o+1)%OUT_W];
    for (int i = 0; i < FOLD_W; i++) folded[i%OUT_W] ^= in_q[i%IN_W];
  end

  // Drive every output from a register
  always_ff @(posedge clk) begin
    out_q <= folded;
  end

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
