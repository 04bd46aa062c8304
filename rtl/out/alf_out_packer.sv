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
    output alf_report_t  rep
);

  localparam int HD_W = 64;
  localparam int HD_PER_BEAT = AXI_DATA_W / HD_W;
  localparam int SLOT_W = $clog2(HD_PER_BEAT);
  localparam int HD_COUNT_W = K_W - $clog2(HD_W) + 1;
  localparam int BEAT_SHIFT = $clog2(AXI_DATA_W);
  localparam int LINE_LSB = $clog2(HDR_BYTES);
  localparam int PEND_DEPTH = 2;
  localparam int MAX_K = int'(CFG.k_max);

  typedef enum logic [2:0] {
    F_IDLE,
    F_DATA,
    F_HEADER,
    F_COMMIT_WAIT,
    F_COMMIT
  } front_state_e;

  typedef struct packed {
    alf_report_t report;
    logic        wrote;
    logic        commit;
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
  } job_info_t;

  logic ports_on;

  // Hold every ready and valid low until reset has been released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ports_on <= 1'b0;
    else ports_on <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Front: requests, packing and header
  // ---------------------------------------------------------------------------

  front_state_e                             state;
  job_info_t                                job;
  logic         [     ITER_W-1:0]           iterations;
  logic         [ AXI_ADDR_W-1:0]           data_addr;
  logic         [MAX_BEATS_W-1:0]           data_beats;
  logic         [            1:0]           req_step;
  logic         [ HD_COUNT_W-1:0]           hd_count;
  logic         [ HD_COUNT_W-1:0]           hd_total;
  logic                                     hd_done;
  logic         [            7:0]           final_status;
  logic         [HD_PER_BEAT-2:0][HD_W-1:0] gather;
  logic         [     SLOT_W-1:0]           slot;
  logic                                     hd_take;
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
  logic                                     commit_skip;

  assign res_ready = ports_on && (state == F_IDLE) && pend_in_ready;
  assign res_take = res_valid && res_ready;

  // Requests, data first and then the header
  assign wr_req_valid = ports_on &&
      (((state == F_DATA || state == F_HEADER) && req_step != 2'd2) ||
       (state == F_COMMIT && req_step == 2'd2));
  always_comb begin
    wr_req = '0;
    if (req_step == 2'd0) begin
      wr_req.addr  = data_addr;
      wr_req.beats = data_beats;
    end else if (req_step == 2'd1) begin
      wr_req.addr  = {job.line, LINE_LSB'(0)};
      wr_req.beats = MAX_BEATS_W'(1);
    end else begin
      wr_req.addr  = {job.harq_line, LINE_LSB'(0)};
      wr_req.beats = MAX_BEATS_W'(1);
    end
  end

  // Hard decisions, eight to a data beat
  assign slot = hd_count[SLOT_W-1:0];
  assign hd_final = (hd_count == hd_total - 1'b1);
  assign beat_full = (slot == SLOT_W'(HD_PER_BEAT - 1)) || hd_final;
  assign hd_ready = ports_on && (state == F_DATA) && !hd_done && (!out_valid || !beat_full);
  assign hd_take = hd_valid && hd_ready;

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

  // Committed HARQ header
  always_comb begin
    harq_header = '0;
    harq_header.valid = 1'b1;
    harq_header.k = 16'(job.k);
    harq_header.pset = job.pset;
    harq_header.count = job.harq_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= F_IDLE;
      req_step <= '0;
      hd_count <= '0;
      hd_total <= '0;
      hd_done <= 1'b0;
      out_valid <= 1'b0;
      out_header <= 1'b0;
    end else begin
      case (state)
        F_IDLE: begin
          if (res_take && res.decoded) begin
            state <= F_DATA;
            req_step <= '0;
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
          if (out_take && out_beat.last) state <= F_HEADER;
        end

        F_HEADER: begin
          if (out_take) state <= job.harq_store ? F_COMMIT_WAIT : F_IDLE;
        end

        // The commit follows the output in request order, so no new result is taken meanwhile
        F_COMMIT_WAIT: begin
          if (commit_go) state <= F_COMMIT;
          else if (commit_skip) state <= F_IDLE;
        end

        F_COMMIT: begin
          if (out_take) state <= F_IDLE;
        end

        default: state <= F_IDLE;
      endcase

      if (wr_req_valid && wr_req_ready) req_step <= req_step + 1'b1;

      // Output beat register, data beats then the header
      if (hd_take && beat_full) begin
        out_valid <= 1'b1;
      end else if (commit_go) begin
        out_valid  <= 1'b1;
        out_header <= 1'b1;
      end else if (out_take && !out_header && out_beat.last) begin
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
      iterations <= res.iterations;
      data_addr <= {res.job.out_addr[AXI_ADDR_W-1:LINE_LSB] + 1'b1, LINE_LSB'(0)};
      data_beats <= MAX_BEATS_W'((32'(res.job.k) + AXI_DATA_W - 1) >> BEAT_SHIFT);
    end
    if (hd_take) begin
      if (!beat_full) gather[slot] <= hd.data;
      if (hd_final) final_status <= hd.status;
    end
    if (hd_take && beat_full) begin
      for (int s = 0; s < HD_PER_BEAT; s++) begin
        if (s < int'(slot)) out_beat.data[HD_W*s+:HD_W] <= gather[s];
        else if (s == int'(slot)) out_beat.data[HD_W*s+:HD_W] <= hd.data;
        else out_beat.data[HD_W*s+:HD_W] <= '0;
        out_beat.strb[(HD_W/8)*s+:(HD_W/8)] <= {(HD_W / 8) {(s <= int'(slot))}};
      end
      out_beat.last <= hd_final;
    end else if (out_take && !out_header && out_beat.last) begin
      out_beat.data <= AXI_DATA_W'(header);
      out_beat.strb <= '1;
      out_beat.last <= 1'b1;
    end else if (commit_go) begin
      out_beat.data <= AXI_DATA_W'(harq_header);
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
      pend_in.report.status = res.status;
      pend_in.wrote = 1'b0;
      pend_in.commit = 1'b0;
    end else begin
      pend_in.report.status = final_status;
      pend_in.report.iterations = iterations;
      pend_in.report.clip_count = job.clip_count;
      pend_in.report.nonzero_count = job.nonzero_count;
      pend_in.wrote = 1'b1;
      pend_in.commit = job.harq_store;
    end
  end

  assign pend_in_valid = (res_take && !res.decoded) || (state == F_HEADER && out_take);

  // ---------------------------------------------------------------------------
  // Back: write responses and the report
  // ---------------------------------------------------------------------------

  logic pend_valid;
  logic pend_pop;
  pend_t pend_head;
  logic [1:0] rsp_index;
  logic rsp_err;
  logic rsp_take;
  logic err_so_far;
  logic rsp_final;
  logic [$clog2(PEND_DEPTH+1)-1:0] pend_count;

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

  assign wr_rsp_ready = ports_on && pend_valid && pend_head.wrote && !rep_valid;
  assign rsp_take = wr_rsp_valid && wr_rsp_ready;
  assign err_so_far = rsp_err || wr_rsp.err;

  // Data response, header response, then the HARQ commit response if the output was written cleanly
  assign rsp_final = (rsp_index == 2'd2) ||
      (rsp_index == 2'd1 && (!pend_head.commit || err_so_far));
  assign commit_go = rsp_take && rsp_index == 2'd1 && pend_head.commit && !err_so_far;
  assign commit_skip = rsp_take && rsp_index == 2'd1 && pend_head.commit && err_so_far;
  assign pend_pop = pend_valid && !rep_valid && (!pend_head.wrote || (rsp_take && rsp_final));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_index <= '0;
      rsp_err   <= 1'b0;
      rep_valid <= 1'b0;
    end else begin
      if (rsp_take) begin
        rsp_index <= rsp_final ? 2'd0 : rsp_index + 2'd1;
        rsp_err   <= rsp_final ? 1'b0 : err_so_far;
      end
      if (pend_pop) rep_valid <= 1'b1;
      else if (rep_ready) rep_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pend_pop) begin
      rep <= pend_head.report;
      if (pend_head.wrote && (rsp_err || wr_rsp.err)) begin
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
                   state == F_HEADER && out_take |-> req_step == 2'd2);
  a_commit_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_go || commit_skip |-> state == F_COMMIT_WAIT);
  a_commit_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pend_valid && pend_head.commit |-> pend_head.wrote);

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
                   !wr_dat_valid && !wr_rsp_ready && !rep_valid);
`endif

endmodule
