// HARQ write path properties in simulation

bind alf_harq_wr alf_harq_wr_props #(
    .SRC_BEATS_W(SRC_BEATS_W)
) u_write_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .hdr_req_valid(hdr_req_valid),
    .hdr_req_ready(hdr_req_ready),
    .hdr_req_addr (hdr_req_addr),
    .hdr_rsp_valid(hdr_rsp_valid),
    .job_addr     (job_addr),
    .job_total    (job_total),
    .outcome_valid(outcome_valid),
    .wr_req_valid (wr_req_valid),
    .wr_req_ready (wr_req_ready),
    .wr_req       (wr_req),
    .wr_rsp_valid (wr_rsp_valid),
    .wr_rsp_ready (wr_rsp_ready)
);
