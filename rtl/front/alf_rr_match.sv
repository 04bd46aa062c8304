// Rate recovery request table and packet matching

module alf_rr_match
  import alf_pkg::*;
  import alf_front_pkg::*;
#(
    parameter type JOB_T = alf_job_t,
    parameter type REQ_T = alf_in_req_t,
    parameter type REP_T = alf_report_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     job_valid,
    output logic                                     job_ready,
    input  JOB_T                                     job,
    input  logic         [                      7:0] epoch,
    input  logic         [                     23:0] input_timeout,
    output logic                                     req_valid,
    input  logic                                     req_ready,
    output REQ_T                                     req,
    input  logic         [LLR_PER_BEAT*LLR_IN_W-1:0] s_tdata,
    input  logic         [         LLR_PER_BEAT-1:0] s_tkeep,
    input  logic                                     s_tlast,
    input  logic         [           2*REQ_ID_W-1:0] s_tuser,
    input  logic                                     s_tvalid,
    output logic                                     s_tready,
    input  logic                                     run,
    input  logic                                     job_room,
    output logic                                     item_valid,
    output alf_rr_item_t                             item,
    output logic                                     job_push,
    output JOB_T                                     job_out,
    output logic                                     rep_valid,
    input  logic                                     rep_ready,
    output REP_T                                     rep,
    output logic                                     drop_event
);

  localparam int USER_W = 2 * REQ_ID_W;
  localparam int COUNT_TOTAL_W = TX_LEN_W + 1;
  localparam int TIMEOUT_W = 24;

  typedef enum logic [1:0] {
    PKT_IDLE,
    PKT_OWN,
    PKT_DRAIN
  } pkt_state_e;

  // Table pointers, in allocation order
  logic           [             RR_PTR_W-1:0] alloc_ptr;
  logic           [             RR_PTR_W-1:0] tail_ptr;
  logic           [             RR_PTR_W-1:0] issue_ptr;
  logic           [             RR_PTR_W-1:0] head_ptr;
  logic           [             RR_PTR_W-1:0] free_ptr;
  logic           [             REQ_ID_W-1:0] alloc_id;
  logic           [             REQ_ID_W-1:0] issue_id;
  logic           [             REQ_ID_W-1:0] head_id;

  // Table entries
  logic           [             REQ_ID_W-1:0] entry_check    [RR_ENTRIES];
  logic           [              QUEUE_W-1:0] entry_qid      [RR_ENTRIES];
  logic           [                ROB_W-1:0] entry_rob      [RR_ENTRIES];
  logic           [                      1:0] entry_engine   [RR_ENTRIES];
  logic           [                TAG_W-1:0] entry_tag      [RR_ENTRIES];
  logic                                       entry_harq     [RR_ENTRIES];
  alf_rr_plan_t                               entry_plan     [RR_ENTRIES];
  alf_rr_retire_e                             entry_status   [RR_ENTRIES];

  // Packet state
  pkt_state_e                                 pkt_state;
  logic           [               USER_W-1:0] pkt_user;
  logic           [        COUNT_TOTAL_W-1:0] llr_left;
  logic                                       held_valid;
  logic           [LLR_PER_BEAT*LLR_IN_W-1:0] held_data;
  logic           [         LLR_PER_BEAT-1:0] held_keep;
  logic                                       held_last;
  logic           [               USER_W-1:0] held_user;
  logic                                       ready_q;
  logic           [            TIMEOUT_W-1:0] timer;
  logic                                       at_limit;

  logic                                       job_fire;
  logic                                       plan_valid;
  alf_rr_plan_t                               plan_out;
  logic                                       req_fire;
  logic           [             RR_PTR_W-1:0] occupancy;
  logic           [             RR_PTR_W-1:0] occupancy_next;
  logic                                       free_advance;
  logic                                       retired_avail;

  // Beat under classification
  logic                                       go;
  logic                                       port_accept;
  logic                                       beat_go;
  logic           [LLR_PER_BEAT*LLR_IN_W-1:0] beat_data;
  logic           [         LLR_PER_BEAT-1:0] beat_keep;
  logic                                       beat_last;
  logic           [               USER_W-1:0] beat_user;
  logic           [               NLLR_W-1:0] beat_llrs;
  logic           [            RR_SLOT_W-1:0] head_slot;
  logic           [             RR_PTR_W-1:0] outstanding;
  logic                                       has_head;
  logic                                       match_head;
  logic                                       match_later;
  logic           [             REQ_ID_W-1:0] later_offset;
  alf_rr_plan_t                               head_plan;
  logic           [        COUNT_TOTAL_W-1:0] left_cur;
  logic                                       full_over;
  logic                                       last_over;
  logic                                       last_exact;
  logic                                       fire;

  // Classification results
  pkt_state_e                                 state_next;
  logic           [               USER_W-1:0] user_next;
  logic           [        COUNT_TOTAL_W-1:0] left_next;
  logic                                       held_load;
  logic                                       retire_one;
  alf_rr_retire_e                             retire_code;
  logic                                       head_beat;
  logic                                       item_first;
  logic                                       item_data;
  logic                                       item_last_good;
  logic                                       item_end_fail;
  logic                                       drop_c;
  logic                                       head_moves;
  logic           [             RR_PTR_W-1:0] head_ptr_next;
  logic           [             RR_PTR_W-1:0] issue_ptr_next;
  logic           [            TIMEOUT_W-1:0] timer_next;
  logic                                       at_limit_next;
  logic                                       limit_if_clear;
  logic                                       limit_if_count;
  logic                                       limit_if_hold;
  logic                                       limit_next;
  logic                                       owed_next;

  // Intake and plan
  assign occupancy = alloc_ptr - free_ptr;
  assign job_fire = job_valid && job_ready;
  assign occupancy_next = occupancy + RR_PTR_W'(job_fire) - RR_PTR_W'(free_advance);

  alf_rr_plan u_plan (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_fire),
      .in_k     (job.k),
      .in_rate  (job.rate),
      .in_scale (job.llr_scale),
      .out_valid(plan_valid),
      .out_plan (plan_out)
  );

  logic [$bits(JOB_T)-1:0] job_rdata;

  alf_ram_1r1w #(
      .WIDTH($bits(JOB_T)),
      .DEPTH(RR_ENTRIES)
  ) u_job_ram (
      .clk  (clk),
      .re   (item_valid && item_first),
      .raddr(head_slot),
      .rdata(job_rdata),
      .we   (job_fire),
      .waddr(alloc_ptr[RR_SLOT_W-1:0]),
      .wdata(job)
  );

  assign job_out   = JOB_T'(job_rdata);

  // Request channel
  assign req_valid = (issue_ptr != tail_ptr);
  assign req_fire  = req_valid && req_ready;
  always_comb begin
    req = '0;
    req.id = issue_id;
    req.check = entry_check[issue_ptr[RR_SLOT_W-1:0]];
    req.qid = entry_qid[issue_ptr[RR_SLOT_W-1:0]];
    req.tag = entry_tag[issue_ptr[RR_SLOT_W-1:0]];
  end

  // Report walker over retired entries. A HARQ job's input failure travels in its end mark
  // instead, and alf_harq reports it once the job's buffer traffic has finished.
  assign retired_avail = (free_ptr != head_ptr);
  assign rep_valid = retired_avail && (entry_status[free_ptr[RR_SLOT_W-1:0]] != RET_GOOD) &&
      !entry_harq[free_ptr[RR_SLOT_W-1:0]];
  assign free_advance = retired_avail && (!rep_valid || rep_ready);

  always_comb begin
    rep = '0;
    rep.qid = entry_qid[free_ptr[RR_SLOT_W-1:0]];
    rep.rob_idx = entry_rob[free_ptr[RR_SLOT_W-1:0]];
    rep.engine = entry_engine[free_ptr[RR_SLOT_W-1:0]];
    rep.engine_valid = 1'b1;
    rep.status = retire_status(entry_status[free_ptr[RR_SLOT_W-1:0]]);
  end

  // Select the beat: a held beat first, then the port
  assign go = run && job_room;
  assign s_tready = ready_q && go;
  assign port_accept = s_tvalid && s_tready;
  assign beat_go = go && (held_valid || port_accept);
  assign beat_data = held_valid ? held_data : s_tdata;
  assign beat_keep = held_valid ? held_keep : s_tkeep;
  assign beat_last = held_valid ? held_last : s_tlast;
  assign beat_user = held_valid ? held_user : s_tuser;

  // Count LLRs of the beat
  always_comb begin
    beat_llrs = '0;
    if (beat_last) begin
      for (int i = 0; i < LLR_PER_BEAT; i++) beat_llrs = beat_llrs + NLLR_W'(beat_keep[i]);
    end else begin
      beat_llrs = NLLR_W'(LLR_PER_BEAT);
    end
  end

  // Match against the oldest and later outstanding requests
  assign head_slot = head_ptr[RR_SLOT_W-1:0];
  assign outstanding = issue_ptr - head_ptr;
  assign has_head = (outstanding != '0);
  assign head_plan = entry_plan[head_slot];
  assign match_head = has_head && (beat_user == {entry_check[head_slot], head_id});
  assign later_offset = beat_user[REQ_ID_W-1:0] - head_id;
  assign match_later = (later_offset != '0) &&
                       ({{(REQ_ID_W + 1 - RR_PTR_W){1'b0}}, outstanding} > {1'b0, later_offset}) &&
                       (entry_check[head_slot + later_offset[RR_SLOT_W-1:0]] == beat_user[USER_W-1:REQ_ID_W]);

  // Compare the beat with the LLRs still owed
  // Only the item flags and the retire code depend on TKEEP. Whether the head retires is decided
  // from TLAST and the owed count alone, which keeps the TKEEP count off the table pointers.
  assign left_cur = (pkt_state == PKT_OWN) ? llr_left : COUNT_TOTAL_W'(head_plan.tx_len);
  assign full_over = (left_cur < COUNT_TOTAL_W'(LLR_PER_BEAT));
  assign last_over = (COUNT_TOTAL_W'(beat_llrs) > left_cur);
  assign last_exact = (COUNT_TOTAL_W'(beat_llrs) == left_cur) && (beat_llrs != '0);
  assign fire = at_limit && go && !held_valid;

  // Classify the beat or the timeout
  always_comb begin
    state_next = pkt_state;
    user_next = pkt_user;
    left_next = llr_left;
    held_load = 1'b0;
    retire_one = 1'b0;
    retire_code = RET_GOOD;
    head_beat = 1'b0;
    item_valid = 1'b0;
    item_first = 1'b0;
    item_data = 1'b0;
    item_last_good = 1'b0;
    item_end_fail = 1'b0;
    drop_c = 1'b0;

    if (beat_go) begin
      if ((pkt_state == PKT_OWN && beat_user == pkt_user) || (pkt_state != PKT_OWN &&
          !(pkt_state == PKT_DRAIN && beat_user == pkt_user) && match_head)) begin
        head_beat  = 1'b1;
        item_valid = 1'b1;
        item_first = (pkt_state != PKT_OWN);
        user_next  = beat_user;
        if (beat_last) begin
          if (last_over) begin
            item_end_fail = 1'b1;
            retire_code   = RET_LONG;
          end else if (last_exact) begin
            item_data = 1'b1;
            item_last_good = 1'b1;
            retire_code = RET_GOOD;
          end else begin
            item_end_fail = 1'b1;
            retire_code   = RET_SHORT;
          end
          retire_one = 1'b1;
          state_next = PKT_IDLE;
        end else if (full_over) begin
          item_end_fail = 1'b1;
          retire_one = 1'b1;
          retire_code = RET_LONG;
          state_next = PKT_DRAIN;
        end else begin
          item_data  = 1'b1;
          state_next = PKT_OWN;
          left_next  = left_cur - COUNT_TOTAL_W'(LLR_PER_BEAT);
        end
      end else if (pkt_state == PKT_OWN) begin
        // Hold the beat one cycle so that it starts the next packet after the head retires
        item_valid = 1'b1;
        item_end_fail = 1'b1;
        retire_one = 1'b1;
        retire_code = RET_SHORT;
        held_load = 1'b1;
        state_next = PKT_IDLE;
      end else if (pkt_state == PKT_DRAIN && beat_user == pkt_user) begin
        if (beat_last) state_next = PKT_IDLE;
      end else if (match_later) begin
        // Fail the oldest request alone and keep the beat, which is matched again next cycle
        item_valid = 1'b1;
        item_first = 1'b1;
        item_end_fail = 1'b1;
        retire_one = 1'b1;
        retire_code = RET_LABEL;
        held_load = 1'b1;
        state_next = PKT_IDLE;
      end else begin
        drop_c = 1'b1;
        user_next = beat_user;
        state_next = beat_last ? PKT_IDLE : PKT_DRAIN;
      end
    end else if (fire) begin
      retire_one = 1'b1;
      retire_code = RET_TIMEOUT;
      item_valid = 1'b1;
      item_end_fail = 1'b1;
      if (pkt_state == PKT_OWN) state_next = PKT_IDLE;
      else item_first = 1'b1;
    end
  end

  // Build the item
  always_comb begin
    item.llr = beat_data;
    item.nllr = beat_llrs;
    item.first = item_first;
    item.data = item_data;
    item.last_good = item_last_good;
    item.end_fail = item_end_fail;
    item.code = retire_code;
    item.plan = head_plan;
  end

  assign drop_event = drop_c;

  // Next head and timeout
  always_comb begin
    head_moves = retire_one;
    head_ptr_next = retire_one ? head_ptr + RR_PTR_W'(1) : head_ptr;
    issue_ptr_next = issue_ptr + RR_PTR_W'(req_fire);

    // Compare each candidate from registers and select late, which keeps the 24-bit compare and
    // the pointer compare off the path from the stream
    limit_if_clear = (input_timeout == '0);
    limit_if_count = (TIMEOUT_W'(timer + TIMEOUT_W'(1)) >= input_timeout);
    limit_if_hold = (timer >= input_timeout);
    if (!has_head || head_moves || (port_accept && head_beat)) begin
      timer_next = '0;
      limit_next = limit_if_clear;
    end else if (s_tready) begin
      timer_next = timer + TIMEOUT_W'(1);
      limit_next = limit_if_count;
    end else begin
      timer_next = timer;
      limit_next = limit_if_hold;
    end

    // Find whether a request stays outstanding
    case ({
      req_fire, retire_one
    })
      2'b10:   owed_next = (outstanding != '1);
      2'b01:   owed_next = (outstanding != RR_PTR_W'(1));
      default: owed_next = has_head;
    endcase
    at_limit_next = owed_next && limit_next;
  end

  // Table control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
      tail_ptr <= '0;
      issue_ptr <= '0;
      head_ptr <= '0;
      free_ptr <= '0;
      alloc_id <= '0;
      issue_id <= '0;
      head_id <= '0;
      job_ready <= 1'b0;
      pkt_state <= PKT_IDLE;
      pkt_user <= '0;
      llr_left <= '0;
      held_valid <= 1'b0;
      ready_q <= 1'b0;
      timer <= '0;
      at_limit <= 1'b0;
      job_push <= 1'b0;
      for (int s = 0; s < RR_ENTRIES; s++) entry_status[s] <= RET_GOOD;
    end else begin
      if (job_fire) begin
        alloc_ptr <= alloc_ptr + RR_PTR_W'(1);
        alloc_id  <= alloc_id + REQ_ID_W'(1);
      end
      if (plan_valid) tail_ptr <= tail_ptr + RR_PTR_W'(1);
      if (req_fire) issue_id <= issue_id + REQ_ID_W'(1);
      issue_ptr <= issue_ptr_next;
      head_ptr  <= head_ptr_next;
      if (retire_one) head_id <= head_id + REQ_ID_W'(1);
      if (free_advance) free_ptr <= free_ptr + RR_PTR_W'(1);
      job_ready <= (occupancy_next < RR_PTR_W'(RR_ENTRIES));

      if (beat_go || fire) begin
        pkt_state <= state_next;
        pkt_user  <= user_next;
        llr_left  <= left_next;
      end
      if (beat_go) held_valid <= held_load;
      ready_q <= !(held_load || (held_valid && !beat_go)) && !at_limit_next;
      timer <= timer_next;
      at_limit <= at_limit_next;
      job_push <= item_valid && item_first;

      // Record the outcome of retired requests
      if (retire_one) entry_status[head_slot] <= retire_code;
    end
  end

  // Entry payload
  always_ff @(posedge clk) begin
    if (job_fire) begin
      entry_check[alloc_ptr[RR_SLOT_W-1:0]] <= check_word(epoch, alloc_id);
      entry_qid[alloc_ptr[RR_SLOT_W-1:0]] <= job.qid;
      entry_rob[alloc_ptr[RR_SLOT_W-1:0]] <= job.rob_idx;
      entry_engine[alloc_ptr[RR_SLOT_W-1:0]] <= job.engine;
      entry_tag[alloc_ptr[RR_SLOT_W-1:0]] <= job.tag;
      entry_harq[alloc_ptr[RR_SLOT_W-1:0]] <= job.harq_combine || job.harq_store;
    end
    if (plan_valid) entry_plan[tail_ptr[RR_SLOT_W-1:0]] <= plan_out;
    if (held_load) begin
      held_data <= beat_data;
      held_keep <= beat_keep;
      held_last <= beat_last;
      held_user <= beat_user;
    end
  end

`ifndef SYNTHESIS
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= RR_PTR_W'(RR_ENTRIES));
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   RR_PTR_W'(head_ptr - free_ptr) <= RR_PTR_W'(issue_ptr - free_ptr) &&
                   RR_PTR_W'(issue_ptr - free_ptr) <= RR_PTR_W'(tail_ptr - free_ptr) &&
                   RR_PTR_W'(tail_ptr - free_ptr) <= occupancy);
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(
      req
  ));
  a_rep_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rep_valid && !rep_ready |=> rep_valid && $stable(
      rep
  ));
  a_held_no_port :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> !s_tready);
  a_limit_no_port :
  assert property (@(posedge clk) disable iff (!rst_n) at_limit |-> !s_tready);
  a_item_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> run);
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> (item_data != item_end_fail));
  a_fail_coded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   item_valid && item_end_fail |-> retire_code != RET_GOOD);
  a_own_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_state == PKT_OWN |-> has_head);
  a_left_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pkt_state == PKT_OWN |-> llr_left <= COUNT_TOTAL_W'(head_plan.tx_len));
`endif

endmodule
