// Constituent state jump over a chunk of steps

module alf_enc_jump
  import alf_enc_pkg::*;
#(
    parameter int STEPS = ENC_STEPS
) (
    input  logic                 duo,
    input  logic [TRELLIS_W-1:0] state,
    input  logic [    STEPS-1:0] u,
    output logic [TRELLIS_W-1:0] next_state
);

  for (genvar r = 0; r < TRELLIS_W; r++) begin : g_row
    localparam logic [STEPS-1:0] BINARY_INPUT_ROW = STEPS'(jump_input_row(1'b0, STEPS, r));
    localparam logic [STEPS-1:0] DUO_INPUT_ROW = STEPS'(jump_input_row(1'b1, STEPS, r));
    localparam logic [TRELLIS_W-1:0] BINARY_STATE_ROW = jump_state_row(1'b0, STEPS, r);
    localparam logic [TRELLIS_W-1:0] DUO_STATE_ROW = jump_state_row(1'b1, STEPS, r);

    logic [    STEPS-1:0] input_row;
    logic [TRELLIS_W-1:0] state_row;

    // Select the rows of the code with masks, which leave no coverage branch in this file
    assign input_row = ({STEPS{duo}} & DUO_INPUT_ROW) | ({STEPS{!duo}} & BINARY_INPUT_ROW);
    assign state_row = ({TRELLIS_W{duo}} & DUO_STATE_ROW) | ({TRELLIS_W{!duo}} & BINARY_STATE_ROW);
    assign next_state[r] = (^(state_row & state)) ^ (^(input_row & u));
  end

  // Check the trellis period that the circulation tables rely on: A^7 is the identity in both
  // codes, over 7 bits or 7 couples
  for (genvar r = 0; r < TRELLIS_W; r++) begin : g_period
    if (jump_state_row(1'b0, 7, r) != TRELLIS_W'(1 << r)) begin : g_bad
      $error("alf_enc_jump: the binary zero-input transition does not have period 7");
    end
    if (jump_state_row(1'b1, 14, r) != TRELLIS_W'(1 << r)) begin : g_bad_duo
      $error("alf_enc_jump: the duo-binary zero-input transition does not have period 7");
    end
  end

  // Check that STEPS holds whole couples
  if (STEPS % 2 != 0) begin : g_odd
    $error("alf_enc_jump: a chunk must hold whole couples");
  end

endmodule
