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

  localparam int LANE_BITS = NUM_STATES * SM_W;

  typedef logic [NUM_LANES-1:0][LANE_BITS-1:0] vec_row_t;

  vec_row_t [1:0] fwd_reg;
  vec_row_t [1:0] bwd_reg;
  vec_row_t [1:0] fwd_next;
  vec_row_t [1:0] bwd_next;
  logic [1:0][LANE_BITS-1:0] fwd_wrap;
  logic [1:0][WIN_W-1:0] shift_left;
  logic [1:0] load;
  logic [1:0] rotate;
  logic [1:0][NUM_LANES-1:0] take_prev;
  logic [1:0][NUM_LANES-1:0] take_next;
  logic [1:0][NUM_LANES-1:0] take_wrap;
  logic [1:0][NUM_LANES-1:0] hold_fwd;
  logic [1:0][NUM_LANES-1:0] hold_bwd;
  logic [1:0] constituent_sel;

  function automatic logic [LANE_BITS-1:0] spread(logic bit_in);
    return {LANE_BITS{bit_in}};
  endfunction

  // Decode one select per lane, so every bit takes one AND-OR of its sources
  always_comb begin
    for (int d = 0; d < 2; d++) begin
      load[d]   = capture && capture_d2 == 1'(d);
      rotate[d] = !load[d] && (shift_left[d] != '0);
      for (int j = 0; j < NUM_LANES; j++) begin
        take_prev[d][j] = rotate[d] && (WIN_W'(j) < windows);
        take_wrap[d][j] = take_prev[d][j] && (WIN_W'(j) == windows - WIN_W'(1));
        take_next[d][j] = take_prev[d][j] && (WIN_W'(j) != windows - WIN_W'(1)) &&
            (j < NUM_LANES - 1);
        hold_fwd[d][j] = !load[d] && !take_prev[d][j];
        hold_bwd[d][j] = !load[d] && !take_wrap[d][j] && !take_next[d][j];
      end
    end
  end

  // Rotate by one window, lane j moving to j+1 forward and to j-1 backward, modulo M
  always_comb begin
    for (int d = 0; d < 2; d++) begin
      fwd_wrap[d] = fwd_reg[d][windows-WIN_W'(1)];
      for (int j = 0; j < NUM_LANES; j++) begin
        fwd_next[d][j] = (fwd_capt[j] & spread(load[d])) | (fwd_reg[d][j] & spread(hold_fwd[d][j]))
            | (((j == 0) ? fwd_wrap[d] : fwd_reg[d][(j+NUM_LANES-1)%NUM_LANES]) &
               spread(take_prev[d][j]));
        bwd_next[d][j] = (bwd_capt[j] & spread(load[d])) |
            (bwd_reg[d][j] & spread(hold_bwd[d][j])) | (bwd_reg[d][0] & spread(take_wrap[d][j])) |
            (bwd_reg[d][(j+1)%NUM_LANES] & spread(take_next[d][j]));
      end
    end
  end

  // Shift counts, one per constituent so that both can rotate at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_left <= '0;
    end else begin
      for (int d = 0; d < 2; d++) begin
        if (load[d]) shift_left[d] <= capture_shift;
        else if (shift_left[d] != '0) shift_left[d] <= shift_left[d] - WIN_W'(1);
      end
    end
  end

  // Capture, then rotate one window per cycle
  always_ff @(posedge clk) begin
    fwd_reg <= fwd_next;
    bwd_reg <= bwd_next;
  end

  assign busy = (shift_left[sel_d2] != '0);

  // Select the constituent with one AND-OR per bit
  assign constituent_sel = sel_zero ? 2'b00 : (sel_d2 ? 2'b10 : 2'b01);

  always_comb begin
    for (int j = 0; j < NUM_LANES; j++) begin
      fwd_init[j] = (fwd_reg[0][j] & spread(constituent_sel[0])) |
          (fwd_reg[1][j] & spread(constituent_sel[1]));
      bwd_init[j] = (bwd_reg[0][j] & spread(constituent_sel[0])) |
          (bwd_reg[1][j] & spread(constituent_sel[1]));
    end
  end

`ifndef SYNTHESIS
  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> (capture_shift < windows))
  else $error("alf_boundary: shift %0d not below %0d windows", capture_shift, windows);

  a_capture_idle :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> (shift_left[capture_d2] == '0))
  else $error("alf_boundary: capture while the previous rotation runs");
`endif

endmodule
