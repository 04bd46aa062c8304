// Window boundary registers

module alf_boundary
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int NUM_LANES = int'(CFG.num_lanes),
    localparam int WIN_W = $clog2(NUM_LANES + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIN_W-1:0] windows,

    // Metrics at the warm-up start points of the neighbouring windows
    input logic                                           capture,
    input logic                                           capture_d2,
    input logic [    WIN_W-1:0]                           capture_shift,
    input logic [NUM_LANES-1:0][NUM_STATES-1:0][SM_W-1:0] fwd_capt,
    input logic [NUM_LANES-1:0][NUM_STATES-1:0][SM_W-1:0] bwd_capt,

    // Start metrics of the next half-iteration of a constituent
    input  logic                                           sel_d2,
    input  logic                                           sel_zero,
    output logic [NUM_LANES-1:0][NUM_STATES-1:0][SM_W-1:0] fwd_init,
    output logic [NUM_LANES-1:0][NUM_STATES-1:0][SM_W-1:0] bwd_init,
    output logic                                           busy
);

  typedef logic [NUM_LANES-1:0][NUM_STATES-1:0][SM_W-1:0] vec_row_t;

  vec_row_t [1:0] fwd_reg;
  vec_row_t [1:0] bwd_reg;
  vec_row_t [1:0] fwd_rot;
  vec_row_t [1:0] bwd_rot;
  logic [1:0][WIN_W-1:0] shift_left;

  // Rotate by one window, lane j moving to j+1 forward and to j-1 backward, modulo M
  always_comb begin
    for (int d = 0; d < 2; d++) begin
      fwd_rot[d] = fwd_reg[d];
      bwd_rot[d] = bwd_reg[d];
      for (int j = 0; j < NUM_LANES; j++) begin
        if (WIN_W'(j) < windows) begin
          fwd_rot[d][j] = (j == 0) ? fwd_reg[d][windows-WIN_W'(1)] : fwd_reg[d][j-1];
          if (WIN_W'(j) == windows - WIN_W'(1)) bwd_rot[d][j] = bwd_reg[d][0];
          else if (j < NUM_LANES - 1) bwd_rot[d][j] = bwd_reg[d][j+1];
        end
      end
    end
  end

  // Shift counts, one per constituent so that both can rotate at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_left <= '0;
    end else begin
      for (int d = 0; d < 2; d++) begin
        if (capture && capture_d2 == 1'(d)) shift_left[d] <= capture_shift;
        else if (shift_left[d] != '0) shift_left[d] <= shift_left[d] - WIN_W'(1);
      end
    end
  end

  // Capture, then rotate one window per cycle
  always_ff @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (capture && capture_d2 == 1'(d)) begin
        fwd_reg[d] <= fwd_capt;
        bwd_reg[d] <= bwd_capt;
      end else if (shift_left[d] != '0) begin
        fwd_reg[d] <= fwd_rot[d];
        bwd_reg[d] <= bwd_rot[d];
      end
    end
  end

  assign busy = (shift_left[sel_d2] != '0);
  assign fwd_init = sel_zero ? '0 : fwd_reg[sel_d2];
  assign bwd_init = sel_zero ? '0 : bwd_reg[sel_d2];

`ifndef SYNTHESIS
  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> (capture_shift < windows))
  else $error("alf_boundary: shift %0d not below %0d windows", capture_shift, windows);

  a_capture_idle :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> (shift_left[capture_d2] == '0))
  else $error("alf_boundary: capture while the previous rotation runs");
`endif

endmodule
