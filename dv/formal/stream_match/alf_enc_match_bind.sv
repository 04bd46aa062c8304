// Bit-stream matcher progress property in simulation

bind alf_enc_match alf_match_progress_props u_progress_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .input_timeout(input_timeout),
    .run          (1'b1),
    .has_head     (has_head),
    .head_beat    (head_beat),
    .head_moves   (head_moves)
);
