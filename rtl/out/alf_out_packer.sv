// Output packer

module alf_out_packer
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    parameter type mem_req_t = alf_mem_req_t,
    parameter type mem_wr_dat_t = alf_mem_wr_dat_t,
    parameter type mem_wr_rsp_t = alf_mem_wr_rsp_t
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         res_valid,
    output logic         res_ready,
    input  alf_dec_res_t res,
    input  logic         hd_valid,
    output logic         hd_ready,
    input  alf_hd_beat_t hd,
    output logic         wr_req_valid,
    input  logic         wr_req_ready,
    output mem_req_t     wr_req,
    output logic         wr_dat_valid,
    input  logic         wr_dat_ready,
    output mem_wr_dat_t  wr_dat,
    input  logic         wr_rsp_valid,
    output logic         wr_rsp_ready,
    input  mem_wr_rsp_t  wr_rsp,
    output logic         rep_valid,
    input  logic         rep_ready,
    output alf_report_t  rep,
    input  logic         store_valid,
    output logic         store_ready,
    input  logic         store_err
);

  localparam int HD_W = 64;
  localparam int HD_PER_BEAT = AXI_DATA_W / HD_W;
  localparam int SLOT_W = $clog2(HD_PER_BEAT);
  localparam int HD_COUNT_W = K_W - $clog2(HD_W) + 1;
  localparam int LINE_LSB = $clog2(HDR_BYTES);
  localparam int PEND_DEPTH = 2;
  localparam int COMMIT_DEPTH = 4;
  localparam int COMMIT_PTR_W = $clog2(COMMIT_DEPTH) + 1;
  localparam int COMMIT_CNT_W = $clog2(COMMIT_DEPTH + 1);
  localparam int KIND_DEPTH = 32;
  localparam int MAX_K = int'(CFG.k_max);

  typedef enum logic [2:0] {
    F_IDLE,
    F_DATA,
    F_HEADER,
    F_DROP,
    F_COMMIT
  } front_state_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:LINE_LSB] line;
    alf_harq_hdr_t                header;
  } commit_t;

  typedef struct packed {
    alf_report_t            report;
    logic                   wrote;
    logic                   commit;
    commit_t                commit_write;
  } pend_t;

  typedef struct packed {
    logic [QUEUE_W-1:0]           qid;
    logic [ROB_W-1:0]             rob_idx;
    logic [1:0]                   engine;
    logic [RING_IDX_W-1:0]        desc_index;
    logic [TAG_W-1:0]             tag;
    logic [K_W-1:0]               k;
    logic [COUNT_W-1:0]           clip_count;
    logic [COUNT_W-1:0]           nonzero_count;
    logic [AXI_ADDR_W-1:LINE_LSB] line;
    logic                         harq_store;
    logic [AXI_ADDR_W-1:LINE_LSB] harq_line;
    logic [PSET_W-1:0]            pset;
    logic [HARQ_CNT_W-1:0]        harq_count;
    logic                         harq_fmt;
    logic [CODE_W-1:0]            code;
  } job_info_t;

  logic ports_on;

  // Hold every ready and valid low until reset has been released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ports_on <= 1'b0;
    else ports_on <= 1'b1;
  end

  // Front: requests, packing and header

  front_state_e                             state;
  job_info_t                                job;
  logic         [     ITER_W-1:0]           iterations;
  logic         [ AXI_ADDR_W-1:0]           data_addr;
  logic                                     beat_requested;
  logic                                     out_final;
  logic         [ HD_COUNT_W-1:0]           hd_count;
  logic         [ HD_COUNT_W-1:0]           hd_total;
  logic                                     hd_done;
  logic         [            7:0]           final_status;
  logic         [HD_PER_BEAT-2:0][HD_W-1:0] gather;
  logic         [     SLOT_W-1:0]           slot;
  logic                                     hd_take;
  logic                                     hd_keep;
  logic                                     hd_final;
  logic                                     beat_full;
  logic                                     out_valid;
  logic                                     out_header;
  logic                                     out_take;
  mem_wr_dat_t                              out_beat;
  logic                                     res_take;
  logic                                     pend_in_valid;
  logic                                     pend_in_ready;
  pend_t                                    pend_in;
  alf_cpl_t                                 header;
  alf_harq_hdr_t                            harq_header;
  logic                                     commit_go;
  logic                                     commit_due;
  commit_t                                  commit_next;
  logic                                     res_store;
  logic                                     outcome_bad;
  logic         [   COMMIT_CNT_W-1:0]       store_open;
  logic                                     store_opened;
  logic                                     store_closed;
  logic                                     kind_in_ready;
  logic                                     req_take;

  // Take a result between commits. A storing job is taken together with its store outcome.
  assign res_store = res.job.harq_store;
  assign res_ready = ports_on && (state == F_IDLE) && !commit_due && pend_in_ready &&
      (32'(store_open) < COMMIT_DEPTH) && (!res_store || store_valid);
  assign res_take = res_valid && res_ready;
  assign store_ready = res_take && res_store;
  assign outcome_bad = res_store && store_err;
  assign store_opened = res_take && res.decoded && res_store && !store_err;
  assign commit_go = ports_on && (state == F_IDLE) && commit_due;

  // Request each beat once it is complete, so a packer never holds the shared write data
  // channel while it gathers decisions: data beats, then the header, or one commit
  assign wr_req_valid = ports_on && kind_in_ready && out_valid && !beat_requested &&
      (state == F_DATA || state == F_HEADER || state == F_COMMIT);
  assign req_take = wr_req_valid && wr_req_ready;

  always_comb begin
    wr_req = '0;
    wr_req.beats = MAX_BEATS_W'(1);
    if (state == F_DATA) wr_req.addr = data_addr;
    else if (state == F_HEADER) wr_req.addr = {job.line, LINE_LSB'(0)};
    else wr_req.addr = {commit_next.line, LINE_LSB'(0)};
  end

  // Hard decisions, eight to a data beat
  assign slot = hd_count[SLOT_W-1:0];
  assign hd_final = (hd_count == hd_total - 1'b1);
  assign beat_full = (slot == SLOT_W'(HD_PER_BEAT - 1)) || hd_final;
  assign hd_ready = ports_on && (((state == F_DATA) && !hd_done && (!out_valid || !beat_full)) ||
                                 ((state == F_DROP) && !hd_done));
  assign hd_take = hd_valid && hd_ready;
  assign hd_keep = hd_take && (state == F_DATA);

  assign out_take = out_valid && wr_dat_ready;
  assign wr_dat_valid = out_valid;
  assign wr_dat = out_beat;

  // Header in the layout of a completion record
  always_comb begin
    header = '0;
    header.tag = job.tag;
    header.status = final_status;
    header.iterations = iterations;
    header.qid = job.qid;
    header.desc_index = job.desc_index;
    header.clip_count = job.clip_count;
    header.nonzero_count = job.nonzero_count;
    header.k = 16'(job.k);
  end

  // Committed HARQ header of the job being written
  always_comb begin
    harq_header = '0;
    harq_header.valid = 1'b1;
    harq_header.k = 16'(job.k);
    harq_header.pset = job.pset;
    harq_header.count = job.harq_count;
    harq_header.format = 2'(job.harq_fmt);
    harq_header.code = job.code;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= F_IDLE;
      beat_requested <= 1'b0;
      hd_count <= '0;
      hd_total <= '0;
      hd_done <= 1'b0;
      out_valid <= 1'b0;
      out_header <= 1'b0;
    end else begin
      case (state)
        F_IDLE: begin
          if (commit_go) begin
            state <= F_COMMIT;
          end else if (res_take && res.decoded) begin
            state <= outcome_bad ? F_DROP : F_DATA;
            hd_count <= '0;
            hd_total <= HD_COUNT_W'(res.job.k >> $clog2(HD_W));
            hd_done <= 1'b0;
          end
        end

        F_DATA: begin
          if (hd_take) begin
            hd_count <= hd_count + 1'b1;
            if (hd_final) hd_done <= 1'b1;
          end
          if (out_take && out_final) state <= F_HEADER;
        end

        F_HEADER: begin
          if (out_take) state <= F_IDLE;
        end

        // Drop the decisions of a job whose sum writes failed
        F_DROP: begin
          if (hd_take) begin
            hd_count <= hd_count + 1'b1;
            if (hd_final) state <= F_IDLE;
          end
        end

        F_COMMIT: begin
          if (out_take) state <= F_IDLE;
        end

        default: state <= F_IDLE;
      endcase

      if (out_take) beat_requested <= 1'b0;
      else if (req_take) beat_requested <= 1'b1;

      // Output beat register, data beats then the header
      if (hd_keep && beat_full) begin
        out_valid <= 1'b1;
      end else if (commit_go) begin
        out_valid  <= 1'b1;
        out_header <= 1'b1;
      end else if (out_take && !out_header && out_final) begin
        out_valid  <= 1'b1;
        out_header <= 1'b1;
      end else if (out_take) begin
        out_valid  <= 1'b0;
        out_header <= 1'b0;
      end
    end
  end

  // Job context and gathered decisions
  always_ff @(posedge clk) begin
    if (res_take) begin
      job.qid <= res.job.qid;
      job.rob_idx <= res.job.rob_idx;
      job.engine <= res.job.engine;
      job.desc_index <= res.job.desc_index;
      job.tag <= res.job.tag;
      job.k <= res.job.k;
      job.clip_count <= res.job.clip_count;
      job.nonzero_count <= res.job.nonzero_count;
      job.line <= res.job.out_addr[AXI_ADDR_W-1:LINE_LSB];
      job.harq_store <= res.job.harq_store;
      job.harq_line <= res.job.harq_dst_addr[AXI_ADDR_W-1:LINE_LSB];
      job.pset <= res.job.pset;
      job.harq_count <= res.job.harq_count;
      job.harq_fmt <= res.job.harq_fmt;
      job.code <= res.job.code;
      iterations <= res.iterations;
      data_addr <= {res.job.out_addr[AXI_ADDR_W-1:LINE_LSB] + 1'b1, LINE_LSB'(0)};
    end else if (req_take && state == F_DATA) begin
      data_addr <= data_addr + AXI_ADDR_W'(AXI_DATA_W / 8);
    end
    if (hd_keep) begin
      if (!beat_full) gather[slot] <= hd.data;
      if (hd_final) final_status <= hd.status;
    end
    if (hd_keep && beat_full) begin
      for (int s = 0; s < HD_PER_BEAT; s++) begin
        if (s < int'(slot)) out_beat.data[HD_W*s+:HD_W] <= gather[s];
        else if (s == int'(slot)) out_beat.data[HD_W*s+:HD_W] <= hd.data;
        else out_beat.data[HD_W*s+:HD_W] <= '0;
        out_beat.strb[(HD_W/8)*s+:(HD_W/8)] <= {(HD_W / 8) {(s <= int'(slot))}};
      end
      out_beat.last <= 1'b1;
      out_final <= hd_final;
    end else if (out_take && !out_header && out_final) begin
      out_beat.data <= AXI_DATA_W'(header);
      out_beat.strb <= '1;
      out_beat.last <= 1'b1;
    end else if (commit_go) begin
      out_beat.data <= AXI_DATA_W'(commit_next.header);
      out_beat.strb <= '1;
      out_beat.last <= 1'b1;
    end
  end

  // Queue the job for its write responses once the header is handed over
  always_comb begin
    pend_in = '0;
    pend_in.report.qid = res_take ? res.job.qid : job.qid;
    pend_in.report.rob_idx = res_take ? res.job.rob_idx : job.rob_idx;
    pend_in.report.engine = res_take ? res.job.engine : job.engine;
    pend_in.report.engine_valid = 1'b0;
    if (res_take) begin
      pend_in.report.status = outcome_bad ? 8'(ST_BUS_ERROR) : res.status;
      pend_in.wrote = 1'b0;
      pend_in.commit = 1'b0;
    end else begin
      pend_in.report.status = final_status;
      pend_in.report.iterations = iterations;
      pend_in.report.clip_count = job.clip_count;
      pend_in.report.nonzero_count = job.nonzero_count;
      pend_in.wrote = 1'b1;
      pend_in.commit = job.harq_store;
      pend_in.commit_write.line = job.harq_line;
      pend_in.commit_write.header = harq_header;
    end
  end

  assign pend_in_valid = (res_take && (!res.decoded || outcome_bad)) ||
      (state == F_HEADER && out_take);

  // Back: write responses and the report

  logic                          pend_valid;
  logic                          pend_pop;
  pend_t                         pend_head;
  logic                          kind_header;
  logic                          rsp_err;
  logic                          rsp_take;
  logic                          err_so_far;
  logic                          rsp_final;
  logic [$clog2(PEND_DEPTH+1)-1:0] pend_count;
  logic                          kind_valid;
  logic                          kind_commit;
  logic [$clog2(KIND_DEPTH+1)-1:0] kind_count;
  logic                          commit_push;
  logic                          commit_pop;
  logic [      COMMIT_PTR_W-1:0] commit_wr_ptr;
  logic [      COMMIT_PTR_W-1:0] commit_issue_ptr;
  logic [      COMMIT_PTR_W-1:0] commit_rd_ptr;
  commit_t                       commit_slot       [COMMIT_DEPTH];
  alf_report_t                   commit_report     [COMMIT_DEPTH];
  alf_report_t                   commit_head;
  logic                          report_load;
  alf_report_t                   report_next;
  logic                          report_err;

  alf_fifo #(
      .T    (pend_t),
      .DEPTH(PEND_DEPTH)
  ) u_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pend_in_valid),
      .in_ready (pend_in_ready),
      .in_data  (pend_in),
      .out_valid(pend_valid),
      .out_ready(pend_pop),
      .out_data (pend_head),
      .count    (pend_count)
  );

  // Kind of every request in flight, in request order
  alf_fifo #(
      .T    (logic [1:0]),
      .DEPTH(KIND_DEPTH)
  ) u_kind (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_take),
      .in_ready (kind_in_ready),
      .in_data  ({state == F_COMMIT, state == F_HEADER}),
      .out_valid(kind_valid),
      .out_ready(rsp_take),
      .out_data ({kind_commit, kind_header}),
      .count    (kind_count)
  );

  // Take data responses at once, as a job's header is requested only after all its data beats.
  // The header response goes to the oldest written job, a commit response to the commit queue.
  assign wr_rsp_ready = ports_on && kind_valid &&
      ((!kind_commit && !kind_header) ||
       (!rep_valid && (kind_commit || (pend_valid && pend_head.wrote))));
  assign rsp_take = wr_rsp_valid && wr_rsp_ready;
  assign err_so_far = rsp_err || wr_rsp.err;

  // Data responses, then the header response; a clean storing job then waits for its commit
  assign rsp_final = rsp_take && kind_header;
  assign commit_push = rsp_final && pend_head.commit && !err_so_far;
  assign commit_pop = rsp_take && kind_commit;
  assign pend_pop = rsp_final ||
      (pend_valid && !pend_head.wrote && !rep_valid && !rsp_final && !commit_pop);
  assign store_closed = commit_pop || (rsp_final && pend_head.commit && err_so_far);

  assign commit_due = commit_issue_ptr != commit_wr_ptr;
  assign commit_next = commit_slot[commit_issue_ptr[COMMIT_PTR_W-2:0]];
  assign commit_head = commit_report[commit_rd_ptr[COMMIT_PTR_W-2:0]];

  always_ff @(posedge clk) begin
    if (commit_push) begin
      commit_slot[commit_wr_ptr[COMMIT_PTR_W-2:0]]   <= pend_head.commit_write;
      commit_report[commit_wr_ptr[COMMIT_PTR_W-2:0]] <= pend_head.report;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_err <= 1'b0;
      rep_valid <= 1'b0;
      commit_wr_ptr <= '0;
      commit_issue_ptr <= '0;
      commit_rd_ptr <= '0;
      store_open <= '0;
    end else begin
      if (rsp_take && !kind_commit) rsp_err <= rsp_final ? 1'b0 : err_so_far;
      if (commit_push) commit_wr_ptr <= commit_wr_ptr + 1'b1;
      if (state == F_COMMIT && out_take) commit_issue_ptr <= commit_issue_ptr + 1'b1;
      if (commit_pop) commit_rd_ptr <= commit_rd_ptr + 1'b1;
      store_open <= store_open + COMMIT_CNT_W'(store_opened) - COMMIT_CNT_W'(store_closed);
      if (report_load) rep_valid <= 1'b1;
      else if (rep_ready) rep_valid <= 1'b0;
    end
  end

  // Report a job without writes, a written job that needs no commit, or a committed job
  assign report_load = commit_pop || (pend_pop && !commit_push);
  assign report_next = commit_pop ? commit_head : pend_head.report;
  assign report_err = commit_pop ? wr_rsp.err : (rsp_final && err_so_far);

  always_ff @(posedge clk) begin
    if (report_load) begin
      rep <= report_next;
      if (report_err) begin
        rep.status <= ST_BUS_ERROR;
        rep.iterations <= '0;
        rep.clip_count <= '0;
        rep.nonzero_count <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [31:0] bytes_written;

  // Count the bytes that each job hands to the master
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bytes_written <= '0;
    else if (res_take) bytes_written <= '0;
    else if (wr_dat_valid && wr_dat_ready)
      bytes_written <= bytes_written + 32'($countones(wr_dat.strb));
  end

  a_res_k :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_take && res.decoded |-> res.job.k[6:0] == '0 && res.job.k != '0 &&
                   32'(res.job.k) <= MAX_K);
  a_res_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_take && res.decoded |-> res.job.out_addr[LINE_LSB-1:0] == '0);
  a_hd_last :
  assert property (@(posedge clk) disable iff (!rst_n) hd_take |-> hd.last == hd_final);
  a_hd_status :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hd_take && hd_final |-> hd.status <= 8'(ST_NO_CRC));
  a_output_size :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == F_HEADER && out_take |->
                   bytes_written + HDR_BYTES == 32'(HDR_BYTES) + 32'(job.k) / 8);
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req
  ));
  a_dat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_dat_valid && !wr_dat_ready |=> wr_dat_valid && $stable(
      wr_dat
  ));
  a_rep_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rep_valid && !rep_ready |=> rep_valid && $stable(
      rep
  ));
  a_pend_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pend_count) <= PEND_DEPTH);
  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n) pend_in_valid |-> pend_in_ready);
  a_header_after_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == F_HEADER && out_take |-> beat_requested);
  a_commit_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pend_valid && pend_head.commit |-> pend_head.wrote);
  a_commit_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_push |-> 32'(COMMIT_PTR_W'(commit_wr_ptr - commit_rd_ptr)) < COMMIT_DEPTH);
  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   COMMIT_PTR_W'(commit_issue_ptr - commit_rd_ptr) <=
                       COMMIT_PTR_W'(commit_wr_ptr - commit_rd_ptr));
  a_commit_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_pop |-> commit_rd_ptr != commit_issue_ptr);
  a_store_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(store_open) <= COMMIT_DEPTH &&
                   32'(COMMIT_PTR_W'(commit_wr_ptr - commit_rd_ptr)) <= 32'(store_open));
  a_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_rsp_valid |-> kind_valid);
  a_kind_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(kind_count) <= KIND_DEPTH);
  a_one_report :
  assert property (@(posedge clk) disable iff (!rst_n) report_load |-> !rep_valid);

  // Judge the ports in reset only after the flops have seen a reset event. Before the first
  // fall of rst_n or the first clock edge in reset they hold the simulator's initial values,
  // which the level-sensitive reset of the silicon never shows.
  logic reset_applied;
  initial reset_applied = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk)
                   !rst_n && reset_applied |-> !res_ready && !hd_ready && !wr_req_valid &&
                   !wr_dat_valid && !wr_rsp_ready && !rep_valid && !store_ready);
`endif

endmodule
