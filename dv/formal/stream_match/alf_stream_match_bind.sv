// Stream matcher progress and late-packet properties in simulation

bind alf_stream_match alf_stream_match_props #(
    .ITEMS       (ITEMS),
    .LEN_W       (LEN_W),
    .LATE_ENTRIES(LATE_ENTRIES)
) u_progress_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .input_timeout (input_timeout),
    .run           (run),
    .req_valid     (req_valid),
    .req_ready     (req_ready),
    .item_valid    (item_valid),
    .item_last_good(item_last_good),
    .item_end_fail (item_end_fail),
    .item_status   (item_status),
    .late_valid    (late_valid),
    .late_user     (late_user),
    .late_start    (late_start),
    .late_excused  (late_excused),
    .late_insert   (late_insert),
    .late_some     (late_some),
    .late_long     (late_long),
    .late_rest     (late_rest),
    .late_more     (late_more),
    .late_left     (late_left),
    .beat_user     (front.user),
    .beat_event    (beat_event),
    .beat_token    (front.token),
    .packet_own    (pkt_own),
    .drain_more    (drain_more),
    .match_head    (match_head),
    .match_later   (match_later)
);
