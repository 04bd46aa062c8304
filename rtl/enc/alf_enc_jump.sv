// Constituent state jump over a chunk of steps

module alf_enc_jump
  import alf_enc_pkg::*;
#(
    parameter int STEPS = ENC_STEPS
) (
    input  logic [TRELLIS_W-1:0] state,
    input  logic [    STEPS-1:0] u,
    output logic [TRELLIS_W-1:0] next_state
);

  for (genvar r = 0; r < TRELLIS_W; r++) begin : g_row
    localparam logic [STEPS-1:0] INPUT_ROW = STEPS'(jump_input_row(STEPS, r));
    localparam logic [TRELLIS_W-1:0] STATE_ROW = jump_state_row(STEPS, r);
    assign next_state[r] = (^(STATE_ROW & state)) ^ (^(INPUT_ROW & u));
  end

  // Check the trellis period that the circulation table relies on: A^7 is the identity
  for (genvar r = 0; r < TRELLIS_W; r++) begin : g_period
    if (jump_state_row(7, r) != TRELLIS_W'(1 << r)) begin : g_bad
      $error("alf_enc_jump: the zero-input transition does not have period 7");
    end
  end

endmodule
