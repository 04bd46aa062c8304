// LLR-stream matcher progress property in simulation

// The bound holds while the groups, the jobs and the reports can all leave, so a stall of any of
// them restarts the count

bind alf_rr_match alf_match_progress_props u_progress_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .input_timeout(input_timeout),
    .run          (run && job_room && rep_ready),
    .has_head     (has_head),
    .head_beat    (head_beat),
    .head_moves   (head_moves)
);
