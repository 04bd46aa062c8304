// Stream matcher progress property in simulation

bind alf_stream_match alf_stream_match_props u_progress_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .input_timeout (input_timeout),
    .run           (run),
    .req_valid     (req_valid),
    .req_ready     (req_ready),
    .item_valid    (item_valid),
    .item_last_good(item_last_good),
    .item_end_fail (item_end_fail)
);
