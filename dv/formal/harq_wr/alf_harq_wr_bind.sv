// HARQ write path properties in simulation

bind alf_harq_wr alf_harq_wr_props u_write_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .hdr_req_valid(hdr_req_valid),
    .hdr_req_ready(hdr_req_ready),
    .hdr_req_addr (hdr_req_addr),
    .hdr_rsp_valid(hdr_rsp_valid),
    .push         (push),
    .job_addr     (job_addr),
    .job_clear    (job_clear),
    .pending      (pending),
    .wr_req_valid (wr_req_valid),
    .wr_req_ready (wr_req_ready),
    .wr_req       (wr_req),
    .wr_rsp_valid (wr_rsp_valid),
    .wr_rsp_ready (wr_rsp_ready)
);
