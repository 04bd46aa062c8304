// Encoder bit-stream request table and packet matching

module alf_enc_match
  import alf_pkg::*;
  import alf_enc_pkg::*;
#(
    parameter type REQ_T = alf_in_req_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  job_valid,
    output logic                  job_ready,
    input  logic [     BUF_W-1:0] job_buf,
    input  logic [ CPL_IDX_W-1:0] job_cpl,
    input  logic [   QUEUE_W-1:0] job_qid,
    input  logic [     TAG_W-1:0] job_tag,
    input  logic [BEAT_CNT_W-1:0] job_beats,
    input  logic [           7:0] epoch,
    input  logic [          23:0] input_timeout,
    output logic                  req_valid,
    input  logic                  req_ready,
    output REQ_T                  req,
    input  logic [BIT_BEAT_W-1:0] s_tdata,
    input  logic                  s_tlast,
    input  logic [2*REQ_ID_W-1:0] s_tuser,
    input  logic                  s_tvalid,
    output logic                  s_tready,
    output logic                  wr_valid,
    output logic [     BUF_W-1:0] wr_buf,
    output logic [BEAT_IDX_W-1:0] wr_row,
    output logic [BIT_BEAT_W-1:0] wr_data,
    output logic                  wr_first,
    output logic                  wr_last,
    output logic                  fail_valid,
    output logic [     BUF_W-1:0] fail_buf,
    output logic [ CPL_IDX_W-1:0] fail_cpl,
    output logic [           7:0] fail_status,
    output logic                  drop_event
);

  localparam int ENTRIES = 4;
  localparam int SLOT_W = $clog2(ENTRIES);
  localparam int PTR_W = SLOT_W + 1;
  localparam int USER_W = 2 * REQ_ID_W;
  localparam int TIMEOUT_W = 24;

  typedef enum logic [1:0] {
    PKT_IDLE,
    PKT_OWN,
    PKT_DRAIN
  } pkt_state_e;

  typedef enum logic [2:0] {
    RET_GOOD,
    RET_LABEL,
    RET_SHORT,
    RET_LONG,
    RET_TIMEOUT
  } retire_e;

  // Table pointers, in allocation order
  logic       [     PTR_W-1:0] alloc_ptr;
  logic       [     PTR_W-1:0] issue_ptr;
  logic       [     PTR_W-1:0] head_ptr;
  logic       [     PTR_W-1:0] free_ptr;
  logic       [  REQ_ID_W-1:0] alloc_id;
  logic       [  REQ_ID_W-1:0] issue_id;
  logic       [  REQ_ID_W-1:0] head_id;

  // Table entries
  logic       [  REQ_ID_W-1:0] entry_check    [ENTRIES];
  logic       [   QUEUE_W-1:0] entry_qid      [ENTRIES];
  logic       [     TAG_W-1:0] entry_tag      [ENTRIES];
  logic       [     BUF_W-1:0] entry_buf      [ENTRIES];
  logic       [ CPL_IDX_W-1:0] entry_cpl      [ENTRIES];
  logic       [BEAT_CNT_W-1:0] entry_beats    [ENTRIES];
  retire_e                     entry_status   [ENTRIES];

  // Packet state
  pkt_state_e                  pkt_state;
  logic       [    USER_W-1:0] pkt_user;
  logic       [BEAT_CNT_W-1:0] beat_count;
  logic                        held_valid;
  logic       [BIT_BEAT_W-1:0] held_data;
  logic                        held_last;
  logic       [    USER_W-1:0] held_user;
  logic                        ready_q;
  logic       [ TIMEOUT_W-1:0] timer;
  logic                        at_limit;

  logic                        job_fire;
  logic                        req_fire;
  logic       [     PTR_W-1:0] occupancy;
  logic                        retired_avail;

  // Beat under classification
  logic                        port_accept;
  logic                        beat_go;
  logic       [BIT_BEAT_W-1:0] beat_data;
  logic                        beat_last;
  logic       [    USER_W-1:0] beat_user;
  logic       [    SLOT_W-1:0] head_slot;
  logic       [     PTR_W-1:0] outstanding;
  logic                        has_head;
  logic                        match_head;
  logic                        match_later;
  logic       [  REQ_ID_W-1:0] later_offset;
  logic       [BEAT_CNT_W-1:0] beat_total;
  logic                        fire;

  // Classification results
  pkt_state_e                  state_next;
  logic       [    USER_W-1:0] user_next;
  logic       [BEAT_CNT_W-1:0] count_next;
  logic                        held_load;
  logic                        retire_one;
  retire_e                     retire_code;
  logic                        label_skip;
  logic                        head_beat;
  logic                        item_first;
  logic                        item_data;
  logic                        item_last_good;
  logic                        drop_c;
  logic                        head_moves;
  logic       [     PTR_W-1:0] head_ptr_next;
  logic       [     PTR_W-1:0] issue_ptr_next;
  logic       [ TIMEOUT_W-1:0] timer_next;
  logic                        at_limit_next;
  logic                        limit_if_clear;
  logic                        limit_if_count;
  logic                        limit_if_hold;
  logic       [     PTR_W-1:0] head_step;

  // Intake
  assign occupancy = alloc_ptr - free_ptr;
  assign job_ready = (occupancy < PTR_W'(ENTRIES));
  assign job_fire  = job_valid && job_ready;

  // Request channel
  assign req_valid = (issue_ptr != alloc_ptr);
  assign req_fire  = req_valid && req_ready;
  always_comb begin
    req = '0;
    req.id = issue_id;
    req.check = entry_check[issue_ptr[SLOT_W-1:0]];
    req.qid = entry_qid[issue_ptr[SLOT_W-1:0]];
    req.tag = entry_tag[issue_ptr[SLOT_W-1:0]];
  end

  // Walk retired entries and announce the failed ones
  assign retired_avail = (free_ptr != head_ptr);
  assign fail_valid = retired_avail && (entry_status[free_ptr[SLOT_W-1:0]] != RET_GOOD);
  assign fail_buf = entry_buf[free_ptr[SLOT_W-1:0]];
  assign fail_cpl = entry_cpl[free_ptr[SLOT_W-1:0]];
  always_comb begin
    case (entry_status[free_ptr[SLOT_W-1:0]])
      RET_LABEL: fail_status = ST_INPUT_LABEL;
      RET_SHORT: fail_status = ST_INPUT_SHORT;
      RET_LONG:  fail_status = ST_INPUT_LONG;
      default:   fail_status = ST_INPUT_TIMEOUT;
    endcase
  end

  // Select the beat: a held beat first, then the port
  assign s_tready = ready_q;
  assign port_accept = s_tvalid && s_tready;
  assign beat_go = held_valid || port_accept;
  assign beat_data = held_valid ? held_data : s_tdata;
  assign beat_last = held_valid ? held_last : s_tlast;
  assign beat_user = held_valid ? held_user : s_tuser;

  // Match against the oldest and later outstanding requests
  assign head_slot = head_ptr[SLOT_W-1:0];
  assign outstanding = issue_ptr - head_ptr;
  assign has_head = (outstanding != '0);
  assign match_head = has_head && (beat_user == {entry_check[head_slot], head_id});
  assign later_offset = beat_user[REQ_ID_W-1:0] - head_id;
  assign match_later = (later_offset != '0) &&
                       ({{(REQ_ID_W + 1 - PTR_W){1'b0}}, outstanding} > {1'b0, later_offset}) &&
                       (entry_check[head_slot + later_offset[SLOT_W-1:0]] == beat_user[USER_W-1:REQ_ID_W]);
  assign beat_total = ((pkt_state == PKT_OWN) ? beat_count : '0) + BEAT_CNT_W'(1);

  // Classify the beat or the timeout
  always_comb begin
    state_next = pkt_state;
    user_next = pkt_user;
    count_next = beat_count;
    held_load = 1'b0;
    retire_one = 1'b0;
    retire_code = RET_GOOD;
    label_skip = 1'b0;
    head_beat = 1'b0;
    item_first = 1'b0;
    item_data = 1'b0;
    item_last_good = 1'b0;
    drop_c = 1'b0;
    fire = 1'b0;

    if (beat_go) begin
      if ((pkt_state == PKT_OWN && beat_user == pkt_user) || (pkt_state != PKT_OWN &&
          !(pkt_state == PKT_DRAIN && beat_user == pkt_user) && match_head)) begin
        head_beat  = 1'b1;
        item_first = (pkt_state != PKT_OWN);
        user_next  = beat_user;
        if (beat_total > entry_beats[head_slot]) begin
          retire_one  = 1'b1;
          retire_code = RET_LONG;
          state_next  = beat_last ? PKT_IDLE : PKT_DRAIN;
        end else if (beat_last) begin
          if (beat_total == entry_beats[head_slot]) begin
            item_data = 1'b1;
            item_last_good = 1'b1;
            retire_code = RET_GOOD;
          end else begin
            retire_code = RET_SHORT;
          end
          retire_one = 1'b1;
          state_next = PKT_IDLE;
        end else begin
          item_data  = 1'b1;
          state_next = PKT_OWN;
          count_next = beat_total;
        end
      end else if (pkt_state == PKT_OWN) begin
        // Hold the beat one cycle so that it starts the next packet after the head retires
        retire_one  = 1'b1;
        retire_code = RET_SHORT;
        held_load   = 1'b1;
        state_next  = PKT_IDLE;
      end else if (pkt_state == PKT_DRAIN && beat_user == pkt_user) begin
        if (beat_last) state_next = PKT_IDLE;
      end else if (match_later) begin
        label_skip = 1'b1;
        held_load  = 1'b1;
        state_next = PKT_IDLE;
      end else begin
        drop_c = 1'b1;
        user_next = beat_user;
        state_next = beat_last ? PKT_IDLE : PKT_DRAIN;
      end
    end

    // Time out in a ready cycle at the limit that took no beat of the packet
    // A beat that ends or skips the packet decides instead, while a drained beat does not stop the timer.
    if (at_limit && s_tready && !head_beat && !retire_one && !label_skip) begin
      fire = 1'b1;
      retire_one = 1'b1;
      retire_code = RET_TIMEOUT;
      if (pkt_state == PKT_OWN) state_next = PKT_IDLE;
    end
  end

  // Buffer write of an accepted data beat
  assign wr_valid = item_data;
  assign wr_buf = entry_buf[head_slot];
  assign wr_row = BEAT_IDX_W'(beat_total - BEAT_CNT_W'(1));
  assign wr_data = beat_data;
  assign wr_first = item_first;
  assign wr_last = item_last_good;
  assign drop_event = drop_c;

  // Next head and timeout
  always_comb begin
    head_step = '0;
    if (retire_one) head_step = PTR_W'(1);
    else if (label_skip) head_step = PTR_W'(later_offset[SLOT_W-1:0]);
    head_moves = retire_one || label_skip;
    head_ptr_next = head_ptr + head_step;
    issue_ptr_next = issue_ptr + PTR_W'(req_fire);

    // Flag the limit for the next ready cycle, comparing registered values only
    limit_if_clear = (input_timeout <= TIMEOUT_W'(1));
    limit_if_count = ((TIMEOUT_W + 1)'(timer) + (TIMEOUT_W + 1)'(2) >= (TIMEOUT_W + 1)'(input_timeout));
    limit_if_hold = ((TIMEOUT_W + 1)'(timer) + (TIMEOUT_W + 1)'(1) >= (TIMEOUT_W + 1)'(input_timeout));
    if (!has_head || head_moves || (port_accept && head_beat)) begin
      timer_next = '0;
      at_limit_next = limit_if_clear;
    end else if (s_tready) begin
      timer_next = timer + TIMEOUT_W'(1);
      at_limit_next = limit_if_count;
    end else begin
      timer_next = timer;
      at_limit_next = limit_if_hold;
    end
    at_limit_next = at_limit_next && (issue_ptr_next != head_ptr_next);
  end

  // Table control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
      issue_ptr <= '0;
      head_ptr <= '0;
      free_ptr <= '0;
      alloc_id <= '0;
      issue_id <= '0;
      head_id <= '0;
      pkt_state <= PKT_IDLE;
      pkt_user <= '0;
      beat_count <= '0;
      held_valid <= 1'b0;
      ready_q <= 1'b0;
      timer <= '0;
      at_limit <= 1'b0;
      for (int e = 0; e < ENTRIES; e++) entry_status[e] <= RET_GOOD;
    end else begin
      if (job_fire) begin
        alloc_ptr <= alloc_ptr + PTR_W'(1);
        alloc_id  <= alloc_id + REQ_ID_W'(1);
      end
      if (req_fire) issue_id <= issue_id + REQ_ID_W'(1);
      issue_ptr <= issue_ptr_next;
      head_ptr  <= head_ptr_next;
      head_id   <= head_id + REQ_ID_W'(head_step);
      if (retired_avail) free_ptr <= free_ptr + PTR_W'(1);

      if (beat_go || fire) begin
        pkt_state  <= state_next;
        pkt_user   <= user_next;
        beat_count <= count_next;
      end
      if (beat_go) held_valid <= held_load;
      ready_q  <= !held_load;
      timer    <= timer_next;
      at_limit <= at_limit_next;

      // Record the outcome of retired requests
      if (retire_one) entry_status[head_slot] <= retire_code;
      if (label_skip) begin
        for (int e = 0; e < ENTRIES; e++) begin
          if (SLOT_W'(SLOT_W'(e) - head_slot) < later_offset[SLOT_W-1:0]) begin
            entry_status[e] <= RET_LABEL;
          end
        end
      end
    end
  end

  // Entry payload
  always_ff @(posedge clk) begin
    if (job_fire) begin
      entry_check[alloc_ptr[SLOT_W-1:0]] <= check_word(epoch, alloc_id);
      entry_qid[alloc_ptr[SLOT_W-1:0]]   <= job_qid;
      entry_tag[alloc_ptr[SLOT_W-1:0]]   <= job_tag;
      entry_buf[alloc_ptr[SLOT_W-1:0]]   <= job_buf;
      entry_cpl[alloc_ptr[SLOT_W-1:0]]   <= job_cpl;
      entry_beats[alloc_ptr[SLOT_W-1:0]] <= job_beats;
    end
    if (held_load) begin
      held_data <= beat_data;
      held_last <= beat_last;
      held_user <= beat_user;
    end
  end

`ifndef SYNTHESIS
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= PTR_W'(ENTRIES));
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   PTR_W'(head_ptr - free_ptr) <= PTR_W'(issue_ptr - free_ptr) &&
                   PTR_W'(issue_ptr - free_ptr) <= occupancy);
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(
      req
  ));
  a_held_no_port :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> !s_tready);
  a_fire_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> s_tready && has_head && !head_beat);
  a_limit_fires :
  assert property (@(posedge clk) disable iff (!rst_n) at_limit && s_tready && !beat_go |-> fire);
  a_timer_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   has_head && s_tready && !beat_go && !fire |=> timer == $past(
      timer
  ) + TIMEOUT_W'(1));
  a_own_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_state == PKT_OWN |-> has_head);
  a_beats_known :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_beats != '0);
`endif

endmodule
