// Scheduler progress properties in simulation

bind alf_sched alf_sched_progress_props #(
    .NUM_REP(NUM_REP)
) u_progress_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .ready_head     (u_cpl.ready_head),
    .pick           (u_cpl.pick),
    .pick_queue     (u_cpl.pick_queue),
    .next_queue     (u_cpl.next_queue),
    .write_valid    (u_cpl.write_valid),
    .record_in_ready(u_cpl.record_in_ready),
    .wr_req_valid   (wr_req_valid),
    .wr_req_ready   (wr_req_ready),
    .wr_dat_valid   (wr_dat_valid),
    .wr_dat_ready   (wr_dat_ready),
    .rep_valid      (rep_valid),
    .rep_ready      (rep_ready),
    .fail_valid     (u_report.fail_valid),
    .fail_ready     (u_report.fail_ready),
    .report_enable  (u_report.enable_ready),
    .next_source    (u_report.next_source)
);
