// Turbo encoder

module alf_encoder
  import alf_pkg::*;
  import alf_enc_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    parameter type JOB_T = alf_job_t,
    parameter type REQ_T = alf_in_req_t,
    parameter type REP_T = alf_report_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  job_valid,
    output logic                  job_ready,
    input  JOB_T                  job,
    input  logic [           7:0] epoch,
    input  logic [          23:0] input_timeout,
    output logic                  req_valid,
    input  logic                  req_ready,
    output REQ_T                  req,
    input  logic [BIT_BEAT_W-1:0] s_tdata,
    input  logic                  s_tlast,
    input  logic [REQ_USER_W-1:0] s_tuser,
    input  logic                  s_tvalid,
    output logic                  s_tready,
    output logic [COD_BEAT_W-1:0] m_tdata,
    output logic                  m_tlast,
    output logic [          39:0] m_tuser,
    output logic                  m_tvalid,
    input  logic                  m_tready,
    output logic                  rep_valid,
    input  logic                  rep_ready,
    output REP_T                  rep,
    output logic                  drop_event
);

  localparam int WORDS = CFG.k_max / BIT_BEAT_W;
  localparam int WORD_W = $clog2(WORDS);
  localparam int CPL_PTR_W = CPL_IDX_W + 1;
  localparam int QUEUE_DEPTH = 4;

  logic                                        alive;

  // Completion table, in intake order
  logic         [CPL_PTR_W-1:0]                cpl_head;
  logic         [CPL_PTR_W-1:0]                cpl_tail;
  logic         [CPL_DEPTH-1:0]                cpl_done;
  logic         [          7:0]                cpl_status    [CPL_DEPTH];
  logic         [  QUEUE_W-1:0]                cpl_qid       [CPL_DEPTH];
  logic         [    ROB_W-1:0]                cpl_rob       [CPL_DEPTH];
  logic                                        cpl_room;
  logic         [CPL_IDX_W-1:0]                cpl_new;

  // Buffers
  logic         [ NUM_BUFS-1:0]                buf_busy;
  logic         [ NUM_BUFS-1:0]                buf_retired;
  logic         [ NUM_BUFS-1:0]                setup_pending;
  logic         [ NUM_BUFS-1:0]                setup_ready;
  alf_enc_ctx_t [ NUM_BUFS-1:0]                ctx;
  alf_enc_ilv_t [ NUM_BUFS-1:0]                tables;
  logic         [ NUM_BUFS-1:0][  CHUNK_W-1:0] chunks;
  logic         [ NUM_BUFS-1:0]                buf_duo;
  logic         [ NUM_BUFS-1:0][TRELLIS_W-1:0] final1;
  logic         [ NUM_BUFS-1:0][TRELLIS_W-1:0] final2;
  logic         [ NUM_BUFS-1:0]                buf_free;
  logic                                        any_free;
  logic         [    BUF_W-1:0]                free_buf;

  // Intake
  logic                                        job_fire;
  logic                                        job_duo;
  logic                                        collision;
  logic                                        match_push;
  alf_enc_ctx_t                                new_ctx;

  always_comb begin
    any_free = 1'b0;
    free_buf = '0;
    for (int b = NUM_BUFS - 1; b >= 0; b--) begin
      if (buf_free[b]) begin
        any_free = 1'b1;
        free_buf = BUF_W'(b);
      end
    end
  end

  assign buf_free = ~buf_busy;
  assign cpl_room = (CPL_PTR_W'(cpl_tail - cpl_head) < CPL_PTR_W'(CPL_DEPTH));
  assign cpl_new = cpl_tail[CPL_IDX_W-1:0];
  assign job_ready = alive && any_free && cpl_room;
  assign job_fire = job_valid && job_ready;
  assign job_duo = (job.code == CODE_DUO);
  assign collision = !contention_free(job.p, job.s);
  assign match_push = job_fire && !collision;

  always_comb begin
    new_ctx = '0;
    new_ctx.qid = job.qid;
    new_ctx.tag = job.tag;
    new_ctx.cpl_idx = cpl_new;
    new_ctx.k = job.k;
    new_ctx.chunks = CHUNK_W'(job.k >> $clog2(ENC_STEPS));
    new_ctx.duo = job_duo;
    new_ctx.steps_mod7 = job_duo ? mod7(job.k >> 1) : mod7(job.k);
    new_ctx.p = job.p;
    new_ctx.s = job.s;
    new_ctx.period = job.rate.period;
    new_ctx.rep_code = job.rate.rep_code;
    new_ctx.phase_step = chunk_phase_step(job.rate.period);
    new_ctx.data_keep = repeat_mask(job.rate.data_mask, job.rate.period);
    new_ctx.parity_keep = repeat_mask(job.rate.parity_mask, job.rate.period);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alive <= 1'b0;
    else alive <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (match_push) ctx[free_buf] <= new_ctx;
  end

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_chunks
    assign chunks[b]  = ctx[b].chunks;
    assign buf_duo[b] = ctx[b].duo;
  end

  // Interleaver setup, in intake order
  logic         [      2:0] setup_q_count;
  logic                     setup_q_valid;
  logic                     setup_q_ready;
  logic         [BUF_W-1:0] setup_q_buf;
  logic                     setup_start_ready;
  logic                     setup_done;
  logic         [BUF_W-1:0] setup_done_buf;
  alf_enc_ilv_t             setup_table;

  alf_fifo #(
      .T    (logic [BUF_W-1:0]),
      .DEPTH(QUEUE_DEPTH)
  ) u_setup_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (match_push),
      .in_ready (setup_q_ready),
      .in_data  (free_buf),
      .out_valid(setup_q_valid),
      .out_ready(setup_start_ready),
      .out_data (setup_q_buf),
      .count    (setup_q_count)
  );

  alf_enc_setup u_setup (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(setup_q_valid),
      .start_ready(setup_start_ready),
      .start_buf  (setup_q_buf),
      .start_duo  (buf_duo[setup_q_buf]),
      .start_k    (ctx[setup_q_buf].k),
      .start_p    (ctx[setup_q_buf].p),
      .start_s    (ctx[setup_q_buf].s),
      .done_valid (setup_done),
      .done_buf   (setup_done_buf),
      .done_table (setup_table)
  );

  always_ff @(posedge clk) begin
    if (setup_done) tables[setup_done_buf] <= setup_table;
  end

  // Bit stream
  logic                  wr_valid;
  logic [     BUF_W-1:0] wr_buf;
  logic [BEAT_IDX_W-1:0] wr_row;
  logic [BIT_BEAT_W-1:0] wr_data;
  logic                  wr_first;
  logic                  wr_last;
  logic                  fail_valid;
  logic [     BUF_W-1:0] fail_buf;
  logic [ CPL_IDX_W-1:0] fail_cpl;
  logic [           7:0] fail_status;

  alf_enc_match #(
      .REQ_T(REQ_T)
  ) u_match (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (match_push),
      .job_buf      (free_buf),
      .job_cpl      (cpl_new),
      .job_qid      (job.qid),
      .job_tag      (job.tag),
      .job_beats    (BEAT_CNT_W'(job.k >> $clog2(BIT_BEAT_W))),
      .epoch        (epoch),
      .input_timeout(input_timeout),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req          (req),
      .s_tdata      (s_tdata),
      .s_tlast      (s_tlast),
      .s_tuser      (s_tuser),
      .s_tvalid     (s_tvalid),
      .s_tready     (s_tready),
      .wr_valid     (wr_valid),
      .wr_buf       (wr_buf),
      .wr_row       (wr_row),
      .wr_data      (wr_data),
      .wr_first     (wr_first),
      .wr_last      (wr_last),
      .fail_valid   (fail_valid),
      .fail_buf     (fail_buf),
      .fail_cpl     (fail_cpl),
      .fail_status  (fail_status),
      .drop_event   (drop_event)
  );

  // Load stage: buffer write and pass 1 of the first constituent
  logic                  load_valid;
  logic [     BUF_W-1:0] load_buf;
  logic [BEAT_IDX_W-1:0] load_row;
  logic [BIT_BEAT_W-1:0] load_data;
  logic                  load_first;
  logic                  load_last;
  logic                  load_duo;
  logic [ TRELLIS_W-1:0] load_state;
  logic [ TRELLIS_W-1:0] load_state_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load_first <= 1'b0;
      load_last  <= 1'b0;
      load_buf   <= '0;
      load_state <= '0;
    end else begin
      load_valid <= wr_valid;
      load_first <= wr_first;
      load_last  <= wr_last;
      if (wr_valid) load_buf <= wr_buf;
      if (load_valid) load_state <= load_state_next;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      load_row  <= wr_row;
      load_data <= wr_data;
    end
  end

  // Code of the buffer being loaded, registered beside the beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_duo <= 1'b0;
    else if (wr_valid) load_duo <= buf_duo[wr_buf];
  end

  alf_enc_jump #(
      .STEPS(BIT_BEAT_W)
  ) u_load_jump (
      .duo       (load_duo),
      .state     (load_first ? '0 : load_state),
      .u         (load_data),
      .next_state(load_state_next)
  );

  always_ff @(posedge clk) begin
    if (load_valid && load_last) final1[load_buf] <= load_state_next;
  end

  // Buffer memories
  logic [ NUM_BUFS-1:0][BIT_BEAT_W-1:0]      nat_rdata;
  logic [ NUM_BUFS-1:0][ ENC_BANKS-1:0][1:0] ilv_rdata;
  logic                                      p1_read_valid;
  logic [    BUF_W-1:0]                      p1_read_buf;
  logic [ENC_BANKS-1:0][    WORD_W-1:0]      p1_read_addr;
  logic                                      p2_nat_valid;
  logic [   WORD_W-1:0]                      p2_nat_addr;
  logic                                      p2_ilv_valid;
  logic [    BUF_W-1:0]                      p2_read_buf;
  logic [ENC_BANKS-1:0][    WORD_W-1:0]      p2_read_addr;

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
    logic p2_owns;
    assign p2_owns = p2_ilv_valid && (p2_read_buf == BUF_W'(b));

    alf_enc_buf #(
        .CFG(CFG)
    ) u_buf (
        .clk      (clk),
        .rst_n    (rst_n),
        .we       (load_valid && (load_buf == BUF_W'(b))),
        .waddr    (WORD_W'(load_row)),
        .wdata    (load_data),
        .nat_re   (p2_nat_valid && (p2_read_buf == BUF_W'(b))),
        .nat_raddr(p2_nat_addr),
        .nat_rdata(nat_rdata[b]),
        .ilv_re   (p2_owns || (p1_read_valid && (p1_read_buf == BUF_W'(b)))),
        .ilv_raddr(p2_owns ? p2_read_addr : p1_read_addr),
        .ilv_rdata(ilv_rdata[b])
    );
  end

  // Pass 1 of the second constituent, in load order
  logic [          2:0] p1_q_count;
  logic                 p1_q_valid;
  logic                 p1_q_ready;
  logic [    BUF_W-1:0] p1_q_buf;
  logic                 p1_start_ready;
  logic                 p1_done;
  logic [    BUF_W-1:0] p1_done_buf;
  logic [TRELLIS_W-1:0] p1_done_state;

  alf_fifo #(
      .T    (logic [BUF_W-1:0]),
      .DEPTH(QUEUE_DEPTH)
  ) u_pass1_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_valid && load_last),
      .in_ready (p1_q_ready),
      .in_data  (load_buf),
      .out_valid(p1_q_valid),
      .out_ready(p1_start_ready && setup_ready[p1_q_buf]),
      .out_data (p1_q_buf),
      .count    (p1_q_count)
  );

  alf_enc_pass1 #(
      .CFG(CFG)
  ) u_pass1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(p1_q_valid && setup_ready[p1_q_buf]),
      .start_ready(p1_start_ready),
      .start_buf  (p1_q_buf),
      .tables     (tables),
      .chunks     (chunks),
      .duo        (buf_duo),
      .read_valid (p1_read_valid),
      .read_buf   (p1_read_buf),
      .read_addr  (p1_read_addr),
      .read_data  (ilv_rdata),
      .done_valid (p1_done),
      .done_buf   (p1_done_buf),
      .done_state (p1_done_state)
  );

  always_ff @(posedge clk) begin
    if (p1_done) final2[p1_done_buf] <= p1_done_state;
  end

  // Pass 2, in load order
  logic          [      2:0] p2_q_count;
  logic                      p2_q_valid;
  logic                      p2_q_ready;
  logic          [BUF_W-1:0] p2_q_buf;
  logic                      p2_start_ready;
  logic                      release_valid;
  logic          [BUF_W-1:0] release_buf;
  logic                      beat_valid;
  logic                      beat_ready;
  alf_enc_beat_t             beat;

  alf_fifo #(
      .T    (logic [BUF_W-1:0]),
      .DEPTH(QUEUE_DEPTH)
  ) u_pass2_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p1_done),
      .in_ready (p2_q_ready),
      .in_data  (p1_done_buf),
      .out_valid(p2_q_valid),
      .out_ready(p2_start_ready),
      .out_data (p2_q_buf),
      .count    (p2_q_count)
  );

  alf_enc_pass2 #(
      .CFG(CFG)
  ) u_pass2 (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (p2_q_valid),
      .start_ready   (p2_start_ready),
      .start_buf     (p2_q_buf),
      .start_ctx     (ctx[p2_q_buf]),
      .start_z1      (final1[p2_q_buf]),
      .start_z2      (final2[p2_q_buf]),
      .tables        (tables),
      .chunks        (chunks),
      .nat_read_valid(p2_nat_valid),
      .nat_read_addr (p2_nat_addr),
      .nat_read_data (nat_rdata),
      .ilv_read_valid(p2_ilv_valid),
      .read_buf      (p2_read_buf),
      .ilv_read_addr (p2_read_addr),
      .ilv_read_data (ilv_rdata),
      .release_valid (release_valid),
      .release_buf   (release_buf),
      .beat_valid    (beat_valid),
      .beat_ready    (beat_ready),
      .beat          (beat)
  );

  // Coded stream, each bit repeated REP times
  logic [          7:0] port_count;
  logic [    TAG_W-1:0] port_tag;
  logic [CPL_IDX_W-1:0] port_cpl;

  alf_enc_repeat u_repeat (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_beat  (beat),
      .m_tvalid (m_tvalid),
      .m_tready (m_tready),
      .m_tdata  (m_tdata),
      .m_tlast  (m_tlast),
      .m_count  (port_count),
      .m_tag    (port_tag),
      .m_cpl_idx(port_cpl)
  );

  assign m_tuser = {port_count, port_tag};

  // Buffer ownership: a buffer is free once its job has released it and its setup is over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_busy <= '0;
      buf_retired <= '0;
      setup_pending <= '0;
      setup_ready <= '0;
    end else begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (match_push && free_buf == BUF_W'(b)) begin
          buf_busy[b] <= 1'b1;
          setup_pending[b] <= 1'b1;
          setup_ready[b] <= 1'b0;
        end else begin
          if (setup_done && setup_done_buf == BUF_W'(b)) begin
            setup_pending[b] <= 1'b0;
            setup_ready[b]   <= 1'b1;
          end
          if ((fail_valid && fail_buf == BUF_W'(b)) || (release_valid && release_buf == BUF_W'(b))) begin
            buf_retired[b] <= 1'b1;
          end
          if (buf_retired[b] && !setup_pending[b]) begin
            buf_busy[b] <= 1'b0;
            buf_retired[b] <= 1'b0;
          end
        end
      end
    end
  end

  // Completion marks and reports
  logic rep_fire;
  logic last_fire;

  assign last_fire = m_tvalid && m_tready && m_tlast;
  assign rep_valid = alive && (cpl_head != cpl_tail) && cpl_done[cpl_head[CPL_IDX_W-1:0]];
  assign rep_fire  = rep_valid && rep_ready;

  always_comb begin
    rep = '0;
    rep.qid = cpl_qid[cpl_head[CPL_IDX_W-1:0]];
    rep.rob_idx = cpl_rob[cpl_head[CPL_IDX_W-1:0]];
    rep.engine_valid = 1'b0;
    rep.status = cpl_status[cpl_head[CPL_IDX_W-1:0]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_head <= '0;
      cpl_tail <= '0;
      cpl_done <= '0;
    end else begin
      if (job_fire) cpl_tail <= cpl_tail + CPL_PTR_W'(1);
      if (rep_fire) cpl_head <= cpl_head + CPL_PTR_W'(1);
      for (int e = 0; e < CPL_DEPTH; e++) begin
        if (job_fire && cpl_new == CPL_IDX_W'(e)) cpl_done[e] <= collision;
        else if (fail_valid && fail_cpl == CPL_IDX_W'(e)) cpl_done[e] <= 1'b1;
        else if (last_fire && port_cpl == CPL_IDX_W'(e)) cpl_done[e] <= 1'b1;
        else if (rep_fire && cpl_head[CPL_IDX_W-1:0] == CPL_IDX_W'(e)) cpl_done[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_fire) begin
      cpl_qid[cpl_new] <= job.qid;
      cpl_rob[cpl_new] <= job.rob_idx;
      cpl_status[cpl_new] <= collision ? ST_ILV_COLLISION : ST_OK;
    end
    if (fail_valid) cpl_status[fail_cpl] <= fail_status;
  end

`ifndef SYNTHESIS
  // Track the block open on the coded stream
  logic                 block_open;
  logic [CPL_IDX_W-1:0] block_cpl;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_open <= 1'b0;
      block_cpl  <= '0;
    end else if (m_tvalid && m_tready) begin
      block_open <= !m_tlast;
      block_cpl  <= port_cpl;
    end
  end

  a_block_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && block_open |-> port_cpl == block_cpl);
  a_block_starts_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_tvalid && !block_open |-> !cpl_done[port_cpl] && cpl_head != cpl_tail);
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid);
  a_k_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_valid |-> job.k >= K_W'(K_MIN) && 32'(job.k) <= CFG.k_max && job.k[6:0] == '0);
  a_code_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_valid |-> job.code == CODE_BINARY || job.code == CODE_DUO);
  a_queue_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(setup_q_count) <= NUM_BUFS && 32'(p1_q_count) <= NUM_BUFS &&
                   32'(p2_q_count) <= NUM_BUFS);
  a_queues_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (match_push |-> setup_q_ready) and (load_valid && load_last |-> p1_q_ready) and
                   (p1_done |-> p2_q_ready));
  a_no_shared_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p1_read_valid && p2_ilv_valid |-> p1_read_buf != p2_read_buf);
  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> buf_busy[load_buf]);
  a_no_write_while_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_valid && p2_ilv_valid |-> load_buf != p2_read_buf);
  a_rep_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rep_valid && !rep_ready |=> rep_valid && $stable(
      rep
  ));
  a_last_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
                   last_fire |-> !cpl_done[port_cpl] && cpl_status[port_cpl] == ST_OK);
  a_port_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> m_tvalid && $stable(
      {m_tdata, m_tlast, m_tuser}
  ));
  a_fail_owner :
  assert property (@(posedge clk) disable iff (!rst_n) fail_valid |-> !cpl_done[fail_cpl]);
`endif

endmodule
