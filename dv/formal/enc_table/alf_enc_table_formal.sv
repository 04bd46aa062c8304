// Encoder request table proof harness

module alf_enc_table_formal
  import alf_pkg::*;
  import alf_enc_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      job_valid,
    input alf_job_t                  job,
    input logic     [           7:0] epoch,
    input logic     [          23:0] input_timeout,
    input logic                      req_ready,
    input logic     [BIT_BEAT_W-1:0] s_tdata,
    input logic                      s_tlast,
    input logic     [REQ_USER_W-1:0] s_tuser,
    input logic                      s_tvalid,
    input logic                      m_tready,
    input logic                      rep_ready
);

  logic                         job_ready;
  logic                         req_valid;
  alf_in_req_t                  req;
  logic                         s_tready;
  logic        [COD_BEAT_W-1:0] m_tdata;
  logic                         m_tlast;
  logic        [          39:0] m_tuser;
  logic                         m_tvalid;
  logic                         rep_valid;
  alf_report_t                  rep;
  logic                         drop_event;

  // Whole encoder at the shipped size, every input free and nothing cut
  alf_encoder #(
      .CFG  (CFG),
      .JOB_T(alf_job_t),
      .REQ_T(alf_in_req_t),
      .REP_T(alf_report_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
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
      .m_tdata      (m_tdata),
      .m_tlast      (m_tlast),
      .m_tuser      (m_tuser),
      .m_tvalid     (m_tvalid),
      .m_tready     (m_tready),
      .rep_valid    (rep_valid),
      .rep_ready    (rep_ready),
      .rep          (rep),
      .drop_event   (drop_event)
  );

  // Start in reset
  logic init_done = 1'b0;

  always_ff @(posedge clk) init_done <= 1'b1;

  always_comb begin
    if (!init_done) assume (!rst_n);
  end

  // Positions are counted from the free pointer, modulo twice the table as the matcher counts
  localparam int ENTRIES = NUM_BUFS;
  localparam int RING = 2 * ENTRIES;
  localparam int PTR_W = $clog2(RING);
  localparam int QUEUE_DEPTH = 4;
  localparam int READ_LAT = 3;
  localparam logic [1:0] PKT_OWN = 2'd1;
  localparam logic [2:0] RET_GOOD = 3'd0;

  function automatic int ahead(logic [PTR_W-1:0] to, logic [PTR_W-1:0] from);
    return (to >= from) ? 32'(to) - 32'(from) : 32'(to) + RING - 32'(from);
  endfunction

  function automatic int slot_of(int ptr);
    return (ptr >= ENTRIES) ? ptr - ENTRIES : ptr;
  endfunction

  // Matcher state
  logic [PTR_W-1:0] free_ptr;
  logic [PTR_W-1:0] head_ptr;
  logic [PTR_W-1:0] issue_ptr;
  logic [PTR_W-1:0] fill_ptr;
  logic [PTR_W-1:0] alloc_ptr;
  logic [PTR_W-1:0] front_issued;
  logic [PTR_W-1:0] second_issued;
  logic [PTR_W-1:0] idle_issued;
  logic             front_valid;
  logic             second_valid;
  logic             idle_owed;
  logic             owning;
  logic             beat_ready;
  int               head_at;
  int               issue_at;
  int               alloc_at;
  int               front_at;
  int               second_at;
  int               idle_at;

  assign free_ptr = u_dut.u_match.u_match.free_ptr;
  assign head_ptr = u_dut.u_match.u_match.head_ptr;
  assign issue_ptr = u_dut.u_match.u_match.issue_ptr;
  assign fill_ptr = u_dut.u_match.u_match.fill_ptr;
  assign alloc_ptr = u_dut.u_match.u_match.alloc_ptr;
  assign front_issued = u_dut.u_match.u_match.front.issued;
  assign second_issued = u_dut.u_match.u_match.second.issued;
  assign idle_issued = u_dut.u_match.u_match.idle_issued;
  assign front_valid = u_dut.u_match.u_match.front_valid;
  assign second_valid = u_dut.u_match.u_match.second_valid;
  assign idle_owed = u_dut.u_match.u_match.idle_owed;
  assign owning = (u_dut.u_match.u_match.pkt_state == PKT_OWN);
  assign beat_ready = u_dut.u_match.u_match.ready_q;
  assign head_at = ahead(head_ptr, free_ptr);
  assign issue_at = ahead(issue_ptr, free_ptr);
  assign alloc_at = ahead(alloc_ptr, free_ptr);
  assign front_at = ahead(front_issued, free_ptr);
  assign second_at = ahead(second_issued, free_ptr);
  assign idle_at = ahead(idle_issued, free_ptr);

  // Places that can hold a buffer
  localparam int TABLE_AT = 0;
  localparam int RETIRED_AT = TABLE_AT + ENTRIES;
  localparam int QUEUE1_AT = RETIRED_AT + 1;
  localparam int PASS1_AT = QUEUE1_AT + QUEUE_DEPTH;
  localparam int QUEUE2_AT = PASS1_AT + READ_LAT + 2;
  localparam int PASS2_AT = QUEUE2_AT + QUEUE_DEPTH;
  localparam int HOLDERS = PASS2_AT + 2;

  logic               retired_entry;
  logic [  BUF_W-1:0] retired_buf;
  logic               retired_good;
  logic               loading;
  logic [HOLDERS-1:0] holder_valid;
  logic [  BUF_W-1:0] holder_id     [ HOLDERS];
  int                 held          [NUM_BUFS];
  logic               ids_legal;

  assign retired_entry = (free_ptr != head_ptr);
  assign retired_buf = u_dut.u_match.u_match.entry_payload[slot_of(32'(free_ptr))].buffer;
  assign retired_good = (u_dut.u_match.u_match.entry_code[slot_of(32'(free_ptr))] == RET_GOOD);
  assign loading = u_dut.load_valid && u_dut.load_last;

  always_comb begin
    // Requests not yet retired, and the retired one that is freed in this cycle
    for (int o = 0; o < ENTRIES; o++) begin
      holder_valid[TABLE_AT+o] = (o < alloc_at - head_at);
      holder_id[TABLE_AT+o] =
          u_dut.u_match.u_match.entry_payload[slot_of((32'(head_ptr)+o)%RING)].buffer;
    end
    holder_valid[RETIRED_AT] = retired_entry;
    holder_id[RETIRED_AT] = retired_buf;

    // Pass 1 queue, pass 1, its read pipeline and its done register
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      holder_valid[QUEUE1_AT+i] = (i < 32'(u_dut.u_pass1_queue.count));
      holder_id[QUEUE1_AT+i] = u_dut.u_pass1_queue.slots[2'(u_dut.u_pass1_queue.rd_ptr+2'(i))];
    end
    holder_valid[PASS1_AT] = u_dut.u_pass1.active;
    holder_id[PASS1_AT] = u_dut.u_pass1.buf_id;
    for (int i = 0; i < READ_LAT; i++) begin
      holder_valid[PASS1_AT+1+i] = u_dut.u_pass1.last_pipe[i];
      holder_id[PASS1_AT+1+i] = u_dut.u_pass1.buf_pipe[i];
    end
    holder_valid[PASS1_AT+READ_LAT+1] = u_dut.u_pass1.done_valid;
    holder_id[PASS1_AT+READ_LAT+1] = u_dut.u_pass1.done_buf;

    // Pass 2 queue, pass 2 and its release pipeline
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      holder_valid[QUEUE2_AT+i] = (i < 32'(u_dut.u_pass2_queue.count));
      holder_id[QUEUE2_AT+i] = u_dut.u_pass2_queue.slots[2'(u_dut.u_pass2_queue.rd_ptr+2'(i))];
    end
    holder_valid[PASS2_AT] = u_dut.u_pass2.active;
    holder_id[PASS2_AT] = u_dut.u_pass2.buf_id;
    holder_valid[PASS2_AT+1] = (u_dut.u_pass2.release_pipe != '0);
    holder_id[PASS2_AT+1] = u_dut.u_pass2.release_buf_q;
  end

  // Count the holders of each buffer, a released buffer that waits for its setup included
  always_comb begin
    ids_legal = 1'b1;
    for (int b = 0; b < NUM_BUFS; b++) held[b] = 32'(u_dut.buf_retired[b]);
    for (int h = 0; h < HOLDERS; h++) begin
      if (holder_valid[h] && 32'(holder_id[h]) >= NUM_BUFS) ids_legal = 1'b0;
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (holder_valid[h] && holder_id[h] == BUF_W'(b)) held[b] = held[b] + 1;
      end
    end
  end

  // Strengthening invariants
  always_comb begin
    if (rst_n) begin
      // Table pointers in order, at most one retired entry waiting
      a_pointers :
      assert (32'(free_ptr) < RING && 32'(head_ptr) < RING && 32'(issue_ptr) < RING &&
              32'(alloc_ptr) < RING && fill_ptr == alloc_ptr && head_at <= 1 &&
              head_at <= issue_at && issue_at <= alloc_at && alloc_at <= ENTRIES);

      // Captured beats and the owed idle cycle lie between the head and the issue pointer
      a_front :
      assert (!front_valid || (!u_dut.u_match.u_match.front.token && 32'(front_issued) < RING &&
              head_at <= front_at && front_at <= issue_at && (!owning || head_at < front_at)));
      a_second :
      assert (!second_valid || (front_valid && !beat_ready &&
              !u_dut.u_match.u_match.second.token && 32'(second_issued) < RING &&
              front_at <= second_at && second_at <= issue_at));
      a_idle :
      assert (!idle_owed || (!second_valid && 32'(idle_issued) < RING && head_at <= idle_at &&
              idle_at <= issue_at && (!front_valid || (!beat_ready && front_at <= idle_at))));
      a_owning : assert (!owning || head_at < issue_at);

      // A last beat in the load stage belongs to the good retired entry
      a_load :
      assert ((!u_dut.load_last || u_dut.load_valid) &&
              (!retired_entry || retired_good == loading) &&
              (!loading || (retired_entry && retired_buf == u_dut.load_buf)));

      // Pass pipelines and queues
      a_pass1_pipe :
      assert ((!u_dut.u_pass1.last_pipe[0] || u_dut.u_pass1.u_read.read_valid) &&
              (!u_dut.u_pass1.last_pipe[1] || u_dut.u_pass1.u_read.data_valid) &&
              (!u_dut.u_pass1.last_pipe[2] || u_dut.u_pass1.u_read.bits_valid));
      a_release_pipe :
      assert (u_dut.u_pass2.release_pipe != 2'b11 &&
              (!u_dut.u_pass2.release_pipe[0] || !u_dut.u_pass2.flush_next));
      a_queues :
      assert (32'(u_dut.u_pass1_queue.count) <= QUEUE_DEPTH &&
              32'(u_dut.u_pass2_queue.count) <= QUEUE_DEPTH &&
              u_dut.u_pass1_queue.wr_ptr ==
              2'(u_dut.u_pass1_queue.rd_ptr + 2'(u_dut.u_pass1_queue.count)) &&
              u_dut.u_pass2_queue.wr_ptr ==
              2'(u_dut.u_pass2_queue.rd_ptr + 2'(u_dut.u_pass2_queue.count)));

      // A busy buffer has exactly one holder and a free buffer none
      a_owner :
      assert (ids_legal && held[0] == 32'(u_dut.buf_busy[0]) &&
              held[1] == 32'(u_dut.buf_busy[1]) && held[2] == 32'(u_dut.buf_busy[2]));
    end
  end

  alf_enc_table_props u_props (
      .clk          (clk),
      .rst_n        (rst_n),
      .match_push   (u_dut.match_push),
      .entries_used (u_dut.u_match.entries_used),
      .buf_busy     (u_dut.buf_busy),
      .buf_retired  (u_dut.buf_retired),
      .fail_valid   (u_dut.fail_valid),
      .fail_buf     (u_dut.fail_buf),
      .release_valid(u_dut.release_valid),
      .release_buf  (u_dut.release_buf)
  );

endmodule
