// Encoder request table properties in simulation

bind alf_encoder alf_enc_table_props u_table_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .match_push   (match_push),
    .entries_used (u_match.entries_used),
    .buf_busy     (buf_busy),
    .buf_retired  (buf_retired),
    .fail_valid   (fail_valid),
    .fail_buf     (fail_buf),
    .release_valid(release_valid),
    .release_buf  (release_buf)
);
