// Input stream request table and packet matching

module alf_stream_match
  import alf_pkg::*;
#(
    parameter int ENTRIES = 16,
    parameter int DATA_W = LLR_PER_BEAT * LLR_IN_W,
    parameter int ITEMS = LLR_PER_BEAT,
    parameter int LEN_W = 17,
    parameter int LATE_ENTRIES = 4,
    parameter type ENTRY_T = logic,
    parameter type REQ_T = alf_in_req_t,
    localparam int SLOT_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int PTR_W = $clog2(2 * ENTRIES),
    localparam int USED_W = $clog2(ENTRIES + 1),
    localparam int ITEM_CNT_W = $clog2(ITEMS + 1),
    localparam int LATE_SLOT_W = (LATE_ENTRIES > 1) ? $clog2(LATE_ENTRIES) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    job_valid,
    input  logic   [   QUEUE_W-1:0] job_qid,
    input  logic   [     TAG_W-1:0] job_tag,
    input  ENTRY_T                  job_entry,
    output logic                    job_room,
    output logic   [    USED_W-1:0] entries_used,
    output logic   [    SLOT_W-1:0] alloc_slot,
    input  logic                    fill_valid,
    input  logic   [     LEN_W-1:0] fill_len,
    output logic   [    SLOT_W-1:0] fill_slot,
    input  logic   [   EPOCH_W-1:0] epoch,
    input  logic   [          23:0] input_timeout,
    output logic                    req_valid,
    input  logic                    req_ready,
    output REQ_T                    req,
    input  logic   [    DATA_W-1:0] s_tdata,
    input  logic   [     ITEMS-1:0] s_tkeep,
    input  logic                    s_tlast,
    input  logic   [REQ_USER_W-1:0] s_tuser,
    input  logic                    s_tvalid,
    output logic                    s_tready,
    input  logic                    run,
    output logic                    item_valid,
    output logic                    item_first,
    output logic                    item_data,
    output logic                    item_last_good,
    output logic                    item_end_fail,
    output logic   [           7:0] item_status,
    output logic   [    DATA_W-1:0] item_beat,
    output logic   [ITEM_CNT_W-1:0] item_count,
    output logic   [    SLOT_W-1:0] item_slot,
    output ENTRY_T                  item_entry,
    output logic                    ret_valid,
    input  logic                    ret_ready,
    output logic   [           7:0] ret_status,
    output logic   [   QUEUE_W-1:0] ret_qid,
    output ENTRY_T                  ret_entry,
    output logic                    drop_event
);

  localparam int USER_W = REQ_USER_W;
  localparam int TIMEOUT_W = 24;
  localparam bit ID_SLOTS = (2 ** SLOT_W == ENTRIES) && (SLOT_W <= REQ_ID_W);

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

  // One captured beat, or a timeout that waits for the item output
  typedef struct packed {
    logic                  token;
    logic                  retry;
    logic [DATA_W-1:0]     data;
    logic [ITEM_CNT_W-1:0] count;
    logic                  last;
    logic [USER_W-1:0]     user;
    logic [PTR_W-1:0]      issued;
  } beat_t;

  // Pointers count modulo twice the table size, so a full table differs from an empty one
  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == 2 * ENTRIES - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  function automatic logic [SLOT_W-1:0] ptr_slot(logic [PTR_W-1:0] ptr);
    return (32'(ptr) >= ENTRIES) ? SLOT_W'(32'(ptr) - ENTRIES) : SLOT_W'(ptr);
  endfunction

  function automatic logic [PTR_W-1:0] ptr_dist(logic [PTR_W-1:0] to, logic [PTR_W-1:0] from);
    return (to >= from) ? to - from : PTR_W'(32'(to) + 2 * ENTRIES - 32'(from));
  endfunction

  function automatic logic [7:0] retire_status(retire_e code);
    case (code)
      RET_GOOD:  return ST_OK;
      RET_LABEL: return ST_INPUT_LABEL;
      RET_SHORT: return ST_INPUT_SHORT;
      RET_LONG:  return ST_INPUT_LONG;
      default:   return ST_INPUT_TIMEOUT;
    endcase
  endfunction

  // Table pointers, in allocation order
  logic       [       PTR_W-1:0] alloc_ptr;
  logic       [       PTR_W-1:0] fill_ptr;
  logic       [       PTR_W-1:0] issue_ptr;
  logic       [       PTR_W-1:0] head_ptr;
  logic       [       PTR_W-1:0] free_ptr;
  logic       [   REQ_NUM_W-1:0] alloc_number;
  logic       [    REQ_ID_W-1:0] issue_id;
  logic       [    REQ_ID_W-1:0] head_id;

  // Table entries
  logic       [ REQ_CHECK_W-1:0] entry_check        [     ENTRIES];
  logic       [     QUEUE_W-1:0] entry_qid          [     ENTRIES];
  logic       [       TAG_W-1:0] entry_tag          [     ENTRIES];
  ENTRY_T                        entry_payload      [     ENTRIES];
  logic       [       LEN_W-1:0] entry_len          [     ENTRIES];
  retire_e                       entry_code         [     ENTRIES];

  // Requests kept after INPUT_TIMEOUT or INPUT_LABEL, written in ring order
  logic       [LATE_ENTRIES-1:0] late_valid;
  logic       [      USER_W-1:0] late_user          [LATE_ENTRIES];
  logic       [LATE_ENTRIES-1:0] late_some;
  logic       [LATE_ENTRIES-1:0] late_long;
  logic       [       LEN_W-1:0] late_rest          [LATE_ENTRIES];
  logic       [ LATE_SLOT_W-1:0] late_wr_slot;

  // Excused items still left in the late packet being drained
  logic                          late_more;
  logic       [       LEN_W-1:0] late_left;

  // Beat stage: the front register is classified, the second one takes a beat while it waits
  logic                          front_valid;
  beat_t                         front;
  logic                          second_valid;
  beat_t                         second;
  beat_t                         captured;
  logic                          idle_owed;
  logic       [       PTR_W-1:0] idle_issued;
  logic                          ready_q;

  // Packet state and timer
  pkt_state_e                    pkt_state;
  logic       [      USER_W-1:0] pkt_user;
  logic       [       LEN_W-1:0] items_left;
  logic       [   TIMEOUT_W-1:0] timer;
  logic                          at_limit;

  logic                          job_fire;
  logic                          req_fire;
  logic                          ret_fire;
  logic       [      USED_W-1:0] used_next;
  logic                          port_accept;

  // Event under classification
  logic                          beat_event;
  logic                          idle_event;
  logic       [       PTR_W-1:0] event_issued;
  logic       [      SLOT_W-1:0] head_slot;
  logic       [      USER_W-1:0] head_user;
  logic       [       PTR_W-1:0] outstanding;
  logic                          has_head;
  logic                          match_head;
  logic       [    REQ_ID_W-1:0] later_offset;
  logic       [      SLOT_W-1:0] later_slot;
  logic                          match_later;
  logic       [       LEN_W-1:0] left_cur;
  logic                          full_over;
  logic                          last_over;
  logic                          last_exact;
  logic                          pkt_own;
  logic                          drain_more;
  logic       [LATE_ENTRIES-1:0] late_hit;
  logic                          late_found;
  logic                          late_first_excused;
  logic                          late_hit_long;
  logic       [       LEN_W-1:0] late_hit_rest;
  logic       [LATE_ENTRIES-1:0] late_same_head;

  // Classification results
  pkt_state_e                    state_next;
  logic       [      USER_W-1:0] user_next;
  logic       [       LEN_W-1:0] left_next;
  logic                          hold;
  logic                          retire_one;
  retire_e                       retire_code;
  logic                          timer_clear;
  logic                          timer_count;
  logic                          fire;
  logic                          make_token;
  logic                          drop_c;
  logic                          late_start;
  logic                          late_excused;
  logic                          late_more_next;
  logic       [       LEN_W-1:0] late_left_next;
  logic                          late_insert;
  logic                          front_free;
  logic                          front_valid_next;
  logic                          second_valid_next;
  logic                          idle_owed_next;
  logic       [   TIMEOUT_W-1:0] timer_next;
  logic                          at_limit_next;
  logic                          limit_if_clear;
  logic                          limit_if_count;
  logic                          limit_if_hold;

  // Intake and fill
  assign job_fire = job_valid;
  assign entries_used = USED_W'(ptr_dist(alloc_ptr, free_ptr));
  assign used_next = entries_used + USED_W'(job_fire) - USED_W'(ret_fire);
  assign alloc_slot = ptr_slot(alloc_ptr);
  assign fill_slot = ptr_slot(fill_ptr);

  // Request channel
  assign req_valid = (issue_ptr != fill_ptr);
  assign req_fire = req_valid && req_ready;

  // Zero the table fields while no request is offered, because the table has no reset and the
  // port must be known from reset on.
  always_comb begin
    req = '0;
    req.id = issue_id;
    if (req_valid) begin
      req.check = entry_check[ptr_slot(issue_ptr)];
      req.qid   = entry_qid[ptr_slot(issue_ptr)];
      req.tag   = entry_tag[ptr_slot(issue_ptr)];
    end
  end

  // Retired entries, oldest first
  assign ret_valid = (free_ptr != head_ptr);
  assign ret_fire = ret_valid && ret_ready;
  assign ret_status = retire_status(entry_code[ptr_slot(free_ptr)]);
  assign ret_qid = entry_qid[ptr_slot(free_ptr)];
  assign ret_entry = entry_payload[ptr_slot(free_ptr)];

  // Capture a beat and count the items of a last beat
  assign s_tready = ready_q;
  assign port_accept = s_tvalid && ready_q;
  always_comb begin
    captured = '0;
    captured.data = s_tdata;
    captured.last = s_tlast;
    captured.user = s_tuser;
    captured.issued = issue_ptr;
    captured.count = ITEM_CNT_W'(ITEMS);
    if (s_tlast) begin
      captured.count = '0;
      for (int i = 0; i < ITEMS; i++) captured.count = captured.count + ITEM_CNT_W'(s_tkeep[i]);
    end
  end

  // Pick the event: the front beat when the items may move, else a ready cycle without a beat
  assign beat_event = front_valid && run;
  assign idle_event = !front_valid && idle_owed;
  assign event_issued = front_valid ? front.issued : idle_issued;

  // Match against the oldest and later requests outstanding when the event was seen
  assign head_slot = ptr_slot(head_ptr);
  assign outstanding = ptr_dist(event_issued, head_ptr);
  assign has_head = (outstanding != '0);
  assign head_user = {entry_check[head_slot], head_id};
  assign match_head = has_head && (front.user == head_user);
  assign later_offset = front.user[REQ_ID_W-1:0] - head_id;
  // IDs and pointers advance together, so with a power-of-two table the ID gives the slot
  if (ID_SLOTS) begin : g_id_slot
    assign later_slot = SLOT_W'(front.user[REQ_ID_W-1:0]);
  end else begin : g_offset_slot
    assign later_slot = ptr_slot(PTR_W'(head_slot) + PTR_W'(later_offset));
  end
  assign match_later = (later_offset != '0) &&
                       ({{(REQ_ID_W + 1 - PTR_W) {1'b0}}, outstanding} > {1'b0, later_offset}) &&
                       (entry_check[later_slot] == front.user[USER_W-1:REQ_ID_W]);

  // Compare the captured item count with the items still owed
  assign left_cur = (pkt_state == PKT_OWN) ? items_left : entry_len[head_slot];
  assign full_over = ({1'b0, left_cur} < (LEN_W + 1)'(ITEMS));
  assign last_over = ((LEN_W + 1)'(front.count) > {1'b0, left_cur});
  assign last_exact = ((LEN_W + 1)'(front.count) == {1'b0, left_cur}) && (front.count != '0);

  // Continue the packet in progress on its own TUSER
  assign pkt_own = (pkt_state == PKT_OWN);
  assign drain_more = (pkt_state == PKT_DRAIN) && (front.user == pkt_user);

  // Compare with the kept failures, beside the head compare
  always_comb begin
    late_hit_long = 1'b0;
    late_first_excused = 1'b0;
    late_hit_rest = '0;
    for (int i = 0; i < LATE_ENTRIES; i++) begin
      late_hit[i] = late_valid[i] && (late_user[i] == front.user);
      late_same_head[i] = late_valid[i] && (late_user[i] == head_user);
      late_first_excused = late_first_excused || (late_hit[i] && late_some[i]);
      late_hit_long = late_hit_long || (late_hit[i] && late_long[i]);
      late_hit_rest = late_hit_rest | (late_rest[i] & {LEN_W{late_hit[i]}});
    end
  end
  assign late_found = |late_hit;

  // Classify the event
  always_comb begin
    state_next = pkt_state;
    user_next = pkt_user;
    left_next = items_left;
    hold = 1'b0;
    retire_one = 1'b0;
    retire_code = RET_GOOD;
    timer_clear = 1'b0;
    timer_count = 1'b0;
    fire = 1'b0;
    make_token = 1'b0;
    item_valid = 1'b0;
    item_first = 1'b0;
    item_data = 1'b0;
    item_last_good = 1'b0;
    item_end_fail = 1'b0;
    drop_c = 1'b0;
    late_start = 1'b0;
    late_excused = 1'b0;
    late_more_next = 1'b0;
    late_left_next = late_left - LEN_W'(ITEMS);

    if (beat_event && front.token) begin
      fire = 1'b1;
    end else if (beat_event) begin
      if ((pkt_own && front.user == pkt_user) || (!pkt_own && !drain_more && match_head)) begin
        timer_clear = 1'b1;
        item_valid  = 1'b1;
        item_first  = (pkt_state != PKT_OWN);
        user_next   = front.user;
        if (front.last) begin
          if (last_over) begin
            item_end_fail = 1'b1;
            retire_code   = RET_LONG;
          end else if (last_exact) begin
            item_data = 1'b1;
            item_last_good = 1'b1;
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
          left_next  = left_cur - LEN_W'(ITEMS);
        end
      end else if (pkt_state == PKT_OWN) begin
        // Keep the beat, which may start the next packet once the head has retired
        timer_clear = 1'b1;
        item_valid = 1'b1;
        item_end_fail = 1'b1;
        retire_one = 1'b1;
        retire_code = RET_SHORT;
        hold = 1'b1;
        state_next = PKT_IDLE;
      end else if (drain_more) begin
        // Restart the head's count on the planned beats of a late packet
        late_excused = late_more;
        timer_clear = late_more;
        timer_count = !late_more && !front.retry;
        late_more_next = late_more && !front.last && ({1'b0, late_left} > (LEN_W + 1)'(ITEMS));
        if (front.last) state_next = PKT_IDLE;
      end else if (match_later) begin
        // Fail the oldest request alone and classify the beat again next cycle
        timer_clear = 1'b1;
        item_valid = 1'b1;
        item_first = 1'b1;
        item_end_fail = 1'b1;
        retire_one = 1'b1;
        retire_code = RET_LABEL;
        hold = 1'b1;
        state_next = PKT_IDLE;
      end else begin
        // Drain the packet, excusing its first beats when it answers a kept failure
        late_start = late_found;
        late_excused = late_first_excused;
        timer_clear = late_first_excused;
        timer_count = !late_first_excused && !front.retry;
        late_more_next = late_hit_long && !front.last;
        late_left_next = late_hit_rest;
        drop_c = 1'b1;
        user_next = front.user;
        state_next = front.last ? PKT_IDLE : PKT_DRAIN;
      end
    end else if (idle_event) begin
      timer_count = 1'b1;
    end

    // Time out on the INPUT_TIMEOUT-th counted cycle
    if (timer_count && has_head && at_limit) begin
      if (beat_event || run) fire = 1'b1;
      else make_token = 1'b1;
    end
    if (fire) begin
      timer_clear = 1'b1;
      item_valid = 1'b1;
      item_end_fail = 1'b1;
      retire_one = 1'b1;
      retire_code = RET_TIMEOUT;
      if (pkt_state == PKT_OWN) state_next = PKT_IDLE;
      else item_first = 1'b1;
    end
  end

  // Keep a request that failed with INPUT_TIMEOUT or INPUT_LABEL
  assign late_insert = retire_one && (retire_code == RET_TIMEOUT || retire_code == RET_LABEL);

  // Items out
  assign item_status = retire_status(retire_code);
  assign item_beat = front.data;
  assign item_count = front.count;
  assign item_slot = head_slot;
  assign item_entry = entry_payload[head_slot];
  assign drop_event = drop_c;

  // Beat stage occupancy
  assign front_free = !front_valid || (beat_event && !hold);
  assign front_valid_next = front_free ? (second_valid || port_accept || make_token) : 1'b1;
  assign second_valid_next = front_free ? (make_token && port_accept) :
      (second_valid || port_accept);
  assign idle_owed_next = (idle_owed && !idle_event) || (ready_q && !s_tvalid);

  // Timer, with each limit compare made from registers and selected late
  always_comb begin
    limit_if_clear = (input_timeout <= TIMEOUT_W'(1));
    limit_if_count = ((TIMEOUT_W + 1)'(timer) + (TIMEOUT_W + 1)'(2) >=
                      (TIMEOUT_W + 1)'(input_timeout));
    limit_if_hold = ((TIMEOUT_W + 1)'(timer) + (TIMEOUT_W + 1)'(1) >=
                     (TIMEOUT_W + 1)'(input_timeout));
    if ((beat_event || idle_event) && (!has_head || timer_clear || make_token)) begin
      timer_next = '0;
      at_limit_next = limit_if_clear;
    end else if (timer_count) begin
      timer_next = timer + TIMEOUT_W'(1);
      at_limit_next = limit_if_count;
    end else begin
      timer_next = timer;
      at_limit_next = limit_if_hold;
    end
  end

  // Table control and beat stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
      fill_ptr <= '0;
      issue_ptr <= '0;
      head_ptr <= '0;
      free_ptr <= '0;
      alloc_number <= '0;
      issue_id <= '0;
      head_id <= '0;
      job_room <= 1'b0;
      front_valid <= 1'b0;
      second_valid <= 1'b0;
      idle_owed <= 1'b0;
      ready_q <= 1'b0;
      pkt_state <= PKT_IDLE;
      pkt_user <= '0;
      items_left <= '0;
      timer <= '0;
      at_limit <= 1'b0;
      late_valid <= '0;
      late_wr_slot <= '0;
      late_more <= 1'b0;
      late_left <= '0;
      for (int e = 0; e < ENTRIES; e++) entry_code[e] <= RET_GOOD;
    end else begin
      if (job_fire) begin
        alloc_ptr <= ptr_inc(alloc_ptr);
        alloc_number <= alloc_number + REQ_NUM_W'(1);
      end
      if (fill_valid) fill_ptr <= ptr_inc(fill_ptr);
      if (req_fire) begin
        issue_ptr <= ptr_inc(issue_ptr);
        issue_id  <= issue_id + REQ_ID_W'(1);
      end
      if (retire_one) begin
        head_ptr <= ptr_inc(head_ptr);
        head_id  <= head_id + REQ_ID_W'(1);
      end
      if (ret_fire) free_ptr <= ptr_inc(free_ptr);
      job_room <= (used_next < USED_W'(ENTRIES));

      front_valid <= front_valid_next;
      second_valid <= second_valid_next;
      idle_owed <= idle_owed_next;
      ready_q <= !second_valid_next && !(idle_owed_next && front_valid_next);

      if (beat_event || fire) begin
        pkt_state  <= state_next;
        pkt_user   <= user_next;
        items_left <= left_next;
      end
      timer <= timer_next;
      at_limit <= at_limit_next;

      // Record the outcome of a retired request
      if (retire_one) entry_code[head_slot] <= retire_code;

      // Take a late packet's entry out, and keep one ID and check word only once
      if (beat_event && !front.token) begin
        late_more <= late_more_next;
        late_left <= late_left_next;
      end
      for (int i = 0; i < LATE_ENTRIES; i++) begin
        if ((late_start && late_hit[i]) || (late_insert && late_same_head[i])) begin
          late_valid[i] <= 1'b0;
        end
      end
      if (late_insert) begin
        late_valid[late_wr_slot] <= 1'b1;
        late_wr_slot <= (32'(late_wr_slot) == LATE_ENTRIES - 1) ? '0 :
            late_wr_slot + LATE_SLOT_W'(1);
      end
    end
  end

  // Kept failures with their planned length, counted in items
  always_ff @(posedge clk) begin
    if (late_insert) begin
      late_user[late_wr_slot] <= head_user;
      late_some[late_wr_slot] <= (entry_len[head_slot] != '0);
      late_long[late_wr_slot] <= ({1'b0, entry_len[head_slot]} > (LEN_W + 1)'(ITEMS));
      late_rest[late_wr_slot] <= entry_len[head_slot] - LEN_W'(ITEMS);
    end
  end

  // Entry payload and beat registers
  always_ff @(posedge clk) begin
    if (job_fire) begin
      entry_check[alloc_slot] <= check_word(epoch, alloc_number);
      entry_qid[alloc_slot] <= job_qid;
      entry_tag[alloc_slot] <= job_tag;
      entry_payload[alloc_slot] <= job_entry;
    end
    if (fill_valid) entry_len[fill_slot] <= fill_len;
    if (ready_q && !s_tvalid) idle_issued <= issue_ptr;

    if (front_free) begin
      if (second_valid) front <= second;
      else if (make_token) begin
        front <= '0;
        front.token <= 1'b1;
        front.issued <= idle_issued;
      end else front <= captured;
    end else if (hold) begin
      front.retry <= 1'b1;
    end
    if (port_accept && !(front_free && !make_token)) second <= captured;
  end

`ifndef SYNTHESIS
  // Find two live kept entries with one ID and check word, and the entry a late packet hit
  logic                   late_duplicate;
  logic [LATE_SLOT_W-1:0] late_hit_slot;

  always_comb begin
    late_duplicate = 1'b0;
    late_hit_slot  = '0;
    for (int i = 0; i < LATE_ENTRIES; i++) begin
      if (late_hit[i]) late_hit_slot = LATE_SLOT_W'(i);
      for (int j = i + 1; j < LATE_ENTRIES; j++) begin
        if (late_valid[i] && late_valid[j] && late_user[i] == late_user[j]) late_duplicate = 1'b1;
      end
    end
  end

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> entries_used < USED_W'(ENTRIES));
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_dist(
      head_ptr, free_ptr
  ) <= ptr_dist(
      issue_ptr, free_ptr
  ) && ptr_dist(
      issue_ptr, free_ptr
  ) <= ptr_dist(
      fill_ptr, free_ptr
  ) && ptr_dist(
      fill_ptr, free_ptr
  ) <= PTR_W'(entries_used));
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(
      req
  ));
  a_req_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !req_valid |-> req.check == '0 && req.qid == '0 && req.tag == '0);
  a_ret_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid && !ret_ready |=> ret_valid && $stable(
      ret_status
  ));
  a_second_behind_front :
  assert property (@(posedge clk) disable iff (!rst_n) second_valid |-> front_valid && !ready_q);
  a_one_idle_owed :
  assert property (@(posedge clk) disable iff (!rst_n) idle_owed && front_valid |-> !ready_q);
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) port_accept |-> !second_valid);
  a_item_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> run);
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> (item_data != item_end_fail));
  a_fail_coded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   item_valid && item_end_fail |-> retire_code != RET_GOOD);
  a_retire_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) retire_one |-> has_head);
  a_token_fires :
  assert property (@(posedge clk) disable iff (!rst_n) beat_event && front.token |-> has_head);
  a_own_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_state == PKT_OWN |-> head_ptr != issue_ptr);
  a_slot_of_id :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !ID_SLOTS || SLOT_W'(head_id) == head_slot && SLOT_W'(alloc_number) == alloc_slot);
  a_data_in_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   item_valid && item_data |-> (LEN_W + 1)'(front.count) <= {1'b0, left_cur});
  a_late_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(late_hit));
  a_late_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) !late_duplicate);
  a_late_removed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   late_start && !late_insert |=> !late_valid[$past(
      late_hit_slot
  )]);
  a_late_kept :
  assert property (@(posedge clk) disable iff (!rst_n) late_insert |=> late_valid[$past(
      late_wr_slot
  )] && late_user[$past(
      late_wr_slot
  )] == $past(
      head_user
  ));
  for (genvar i = 0; i < LATE_ENTRIES; i++) begin : g_late_keep
    a_late_others_stay :
    assert property (@(posedge clk) disable iff (!rst_n)
                     late_valid[i] && !late_hit[i] &&
                     !(late_insert && (late_same_head[i] || 32'(late_wr_slot) == i)) |=> late_valid[i]);
  end
  a_late_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   late_start |-> !match_head && !match_later && !item_data);
  a_late_drain :
  assert property (@(posedge clk) disable iff (!rst_n) late_more |-> pkt_state == PKT_DRAIN);
  a_late_no_count :
  assert property (@(posedge clk) disable iff (!rst_n) late_excused |-> !timer_count && !fire);
  a_left_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pkt_state == PKT_OWN |-> items_left <= entry_len[head_slot]);
`endif

endmodule
