// Radix-4 SISO lane

module alf_siso_lane
  import alf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [3:0] ext_scale,

    // Forward recursion, one radix-4 step per cycle
    input  logic                                    fwd_valid,
    input  logic                                    fwd_first,
    input  logic        [NUM_STATES-1:0][ SM_W-1:0] fwd_init,
    input  logic signed [           1:0][ LU_W-1:0] fwd_lu,
    input  logic signed [           1:0][ CH_W-1:0] fwd_lp,
    input  logic signed [           1:0][ CH_W-1:0] fwd_ls,
    input  logic                                    fwd_emit,
    input  logic        [NUM_STATES-1:0][ SM_W-1:0] fwd_peer,
    output logic        [NUM_STATES-1:0][ SM_W-1:0] fwd_metric,
    output logic                                    fwd_out_valid,
    output logic signed [           1:0][EXT_W-1:0] fwd_ext,
    output logic        [           1:0]            fwd_hd,

    // Backward recursion, one radix-4 step per cycle
    input  logic                                    bwd_valid,
    input  logic                                    bwd_first,
    input  logic        [NUM_STATES-1:0][ SM_W-1:0] bwd_init,
    input  logic signed [           1:0][ LU_W-1:0] bwd_lu,
    input  logic signed [           1:0][ CH_W-1:0] bwd_lp,
    input  logic signed [           1:0][ CH_W-1:0] bwd_ls,
    input  logic                                    bwd_emit,
    input  logic        [NUM_STATES-1:0][ SM_W-1:0] bwd_peer,
    output logic        [NUM_STATES-1:0][ SM_W-1:0] bwd_metric,
    output logic                                    bwd_out_valid,
    output logic signed [           1:0][EXT_W-1:0] bwd_ext,
    output logic        [           1:0]            bwd_hd
);
  /*verilator hier_block*/

  import alf_lane_pkg::*;

  localparam int SIDE_W = 2 * LU_W + 2 * CH_W;

  // Step controls
  logic fwd_load;
  logic fwd_valid_q;
  logic fwd_emit_q;
  logic bwd_load;
  logic bwd_valid_q;
  logic bwd_emit_q;

  // Step data
  logic [1:0][BM_W-1:0] fwd_sum;
  logic [1:0][BM_W-1:0] bwd_sum;
  logic [1:0][BM_W-1:0] fwd_sum_q;
  logic [1:0][BM_W-1:0] bwd_sum_q;
  logic [NUM_BRANCHES-1:0][BM_W-1:0] fwd_branch;
  logic [NUM_BRANCHES-1:0][BM_W-1:0] bwd_branch;
  logic [NUM_STATES-1:0][SM_W-1:0] fwd_peer_q;
  logic [NUM_STATES-1:0][SM_W-1:0] bwd_peer_q;
  logic signed [1:0][LU_W-1:0] fwd_lu_q;
  logic signed [1:0][LU_W-1:0] bwd_lu_q;
  logic signed [1:0][CH_W-1:0] fwd_lp_q;
  logic signed [1:0][CH_W-1:0] bwd_lp_q;
  logic signed [1:0][CH_W-1:0] fwd_ls_q;
  logic signed [1:0][CH_W-1:0] bwd_ls_q;

  // Recursions
  logic [NUM_STATES-1:0][SM_W-1:0] fwd_state;
  logic [NUM_STATES-1:0][SM_W-1:0] bwd_state;

  // Output metrics
  logic fwd_llr_valid;
  logic bwd_llr_valid;
  logic signed [1:0][LLR_W-1:0] fwd_llr;
  logic signed [1:0][LLR_W-1:0] bwd_llr;
  logic [SIDE_W-1:0] fwd_side;
  logic [SIDE_W-1:0] bwd_side;

  // Add the unit and parity values of every trellis step
  always_comb begin
    for (int step = 0; step < 2; step++) begin
      fwd_sum[step] = BM_W'($signed(fwd_lu[step])) + BM_W'($signed(fwd_lp[step]));
      bwd_sum[step] = BM_W'($signed(bwd_lu[step])) + BM_W'($signed(bwd_lp[step]));
    end
  end

  // Register step controls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= 1'b0;
      fwd_emit_q  <= 1'b0;
      bwd_valid_q <= 1'b0;
      bwd_emit_q  <= 1'b0;
    end else begin
      fwd_valid_q <= fwd_valid;
      fwd_emit_q  <= fwd_valid && fwd_emit;
      bwd_valid_q <= bwd_valid;
      bwd_emit_q  <= bwd_valid && bwd_emit;
    end
  end

  // Register step data
  always_ff @(posedge clk) begin
    if (fwd_valid) begin
      fwd_sum_q <= fwd_sum;
      fwd_lu_q  <= fwd_lu;
      fwd_lp_q  <= fwd_lp;
      fwd_ls_q  <= fwd_ls;
    end
    if (fwd_valid && fwd_emit) fwd_peer_q <= fwd_peer;
    if (bwd_valid) begin
      bwd_sum_q <= bwd_sum;
      bwd_lu_q  <= bwd_lu;
      bwd_lp_q  <= bwd_lp;
      bwd_ls_q  <= bwd_ls;
    end
    if (bwd_valid && bwd_emit) bwd_peer_q <= bwd_peer;
  end

  // Branch metrics of both recursions
  alf_branch_r4 u_fwd_branch (
      .sum   (fwd_sum_q),
      .lu    (fwd_lu_q),
      .lp    (fwd_lp_q),
      .branch(fwd_branch)
  );

  alf_branch_r4 u_bwd_branch (
      .sum   (bwd_sum_q),
      .lu    (bwd_lu_q),
      .lp    (bwd_lp_q),
      .branch(bwd_branch)
  );

  // Forward and backward recursions, loaded with the start vector as its first step comes in
  assign fwd_load = fwd_valid && fwd_first;
  assign bwd_load = bwd_valid && bwd_first;

  alf_acs_r4 #(
      .BACKWARD(1'b0)
  ) u_fwd_acs (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (fwd_load),
      .init      (fwd_init),
      .step_valid(fwd_valid_q),
      .branch    (fwd_branch),
      .metric    (fwd_state)
  );

  alf_acs_r4 #(
      .BACKWARD(1'b1)
  ) u_bwd_acs (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (bwd_load),
      .init      (bwd_init),
      .step_valid(bwd_valid_q),
      .branch    (bwd_branch),
      .metric    (bwd_state)
  );

  // Show each step's start vector, then hold the last result
  always_ff @(posedge clk) begin
    fwd_metric <= fwd_state;
    bwd_metric <= bwd_state;
  end

  // Combine own and peer metrics
  alf_llr_r4 #(
      .SIDE_W(SIDE_W)
  ) u_fwd_llr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fwd_emit_q),
      .alpha    (fwd_state),
      .beta     (fwd_peer_q),
      .sum      (fwd_sum_q),
      .lu       (fwd_lu_q),
      .lp       (fwd_lp_q),
      .side_in  ({fwd_lu_q, fwd_ls_q}),
      .out_valid(fwd_llr_valid),
      .llr      (fwd_llr),
      .side_out (fwd_side)
  );

  alf_llr_r4 #(
      .SIDE_W(SIDE_W)
  ) u_bwd_llr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bwd_emit_q),
      .alpha    (bwd_peer_q),
      .beta     (bwd_state),
      .sum      (bwd_sum_q),
      .lu       (bwd_lu_q),
      .lp       (bwd_lp_q),
      .side_in  ({bwd_lu_q, bwd_ls_q}),
      .out_valid(bwd_llr_valid),
      .llr      (bwd_llr),
      .side_out (bwd_side)
  );

  // Scale, add the systematic value and saturate
  alf_ext_out u_fwd_ext (
      .clk      (clk),
      .rst_n    (rst_n),
      .ext_scale(ext_scale),
      .in_valid (fwd_llr_valid),
      .llr      (fwd_llr),
      .lu       (fwd_side[SIDE_W-1-:2*LU_W]),
      .ls       (fwd_side[2*CH_W-1:0]),
      .out_valid(fwd_out_valid),
      .ext      (fwd_ext),
      .hd       (fwd_hd)
  );

  alf_ext_out u_bwd_ext (
      .clk      (clk),
      .rst_n    (rst_n),
      .ext_scale(ext_scale),
      .in_valid (bwd_llr_valid),
      .llr      (bwd_llr),
      .lu       (bwd_side[SIDE_W-1-:2*LU_W]),
      .ls       (bwd_side[2*CH_W-1:0]),
      .out_valid(bwd_out_valid),
      .ext      (bwd_ext),
      .hd       (bwd_hd)
  );

`ifndef SYNTHESIS
  function automatic logic inputs_in_range(logic signed [1:0][LU_W-1:0] lu,
                                           logic signed [1:0][CH_W-1:0] lp,
                                           logic signed [1:0][CH_W-1:0] ls);
    logic ok;
    ok = 1'b1;
    for (int step = 0; step < 2; step++) begin
      if ($signed(lu[step]) > LU_W'(LU_MAX) || $signed(lu[step]) < -LU_W'(LU_MAX)) ok = 1'b0;
      if ($signed(lp[step]) > CH_W'(CH_MAX) || $signed(lp[step]) < -CH_W'(CH_MAX)) ok = 1'b0;
      if ($signed(ls[step]) > CH_W'(CH_MAX) || $signed(ls[step]) < -CH_W'(CH_MAX)) ok = 1'b0;
    end
    return ok;
  endfunction

  // Emit steps in flight
  logic [LANE_EXT_LAT-1:0] fwd_emit_history;
  logic [LANE_EXT_LAT-1:0] bwd_emit_history;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_emit_history <= '0;
      bwd_emit_history <= '0;
    end else begin
      fwd_emit_history <= {fwd_emit_history[LANE_EXT_LAT-2:0], fwd_valid && fwd_emit};
      bwd_emit_history <= {bwd_emit_history[LANE_EXT_LAT-2:0], bwd_valid && bwd_emit};
    end
  end

  a_fwd_range :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_valid |-> inputs_in_range(
      fwd_lu, fwd_lp, fwd_ls
  ));
  a_bwd_range :
  assert property (@(posedge clk) disable iff (!rst_n) bwd_valid |-> inputs_in_range(
      bwd_lu, bwd_lp, bwd_ls
  ));
  a_fwd_emit_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_emit |-> fwd_valid);
  a_bwd_emit_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bwd_emit |-> bwd_valid);
  a_fwd_ext_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_out_valid == fwd_emit_history[LANE_EXT_LAT-1]);
  a_bwd_ext_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    bwd_out_valid == bwd_emit_history[LANE_EXT_LAT-1]);
  a_scale_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fwd_emit_history != '0 || bwd_emit_history != '0) |-> $stable(
      ext_scale
  ));
`endif

endmodule
