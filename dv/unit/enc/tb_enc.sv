// Encoder unit testbench

module tb_enc;
  import alf_pkg::*;
  import alf_enc_pkg::REP_MAX;
  import alf_model_dpi_pkg::*;

  localparam int TIMEOUT_CYCLES = 700;
  localparam int DRAIN_LIMIT = 200_000;
  localparam int BLOCK_BUDGET = 364;
  localparam int THROUGHPUT_JOBS = 8;
  localparam real CLOCK_GHZ = 0.533;
  localparam real TARGET_GBPS = 12.0;
  localparam int SEARCH_LIMIT = 20_000;
  localparam int DUO_K_HALF = 4096;

  // Codes of the jobs of a throughput run
  typedef enum int {
    CODES_BINARY,
    CODES_DUO,
    CODES_ALTERNATE
  } codes_e;

  typedef enum int {
    KIND_GOOD,
    KIND_SHORT,
    KIND_LONG,
    KIND_LONG_LAST,
    KIND_CHANGE,
    KIND_BAD_CHECK,
    KIND_UNKNOWN,
    KIND_SKIP,
    KIND_STALL,
    KIND_TIMEOUT,
    KIND_COLLIDE,
    KIND_END_CHANGE
  } kind_e;

  class tb_job;
    int                        index;
    alf_job_t                  job;
    chandle                    model;
    kind_e                     kind;
    int                        rep;
    int                        beats;
    int                        kept_bits;
    int                        coded_beats;
    int                        cut;
    int                        seen_beats;
    int                        buf_id;
    logic     [COD_BEAT_W-1:0] expected_data [$];
    int                        expected_count[$];
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic job_valid;
  logic job_ready;
  alf_job_t job;
  logic [7:0] epoch;
  logic [23:0] input_timeout;
  logic req_valid;
  logic req_ready;
  alf_in_req_t req;
  logic [BIT_BEAT_W-1:0] s_tdata;
  logic s_tlast;
  logic [REQ_USER_W-1:0] s_tuser;
  logic s_tvalid;
  logic s_tready;
  logic [COD_BEAT_W-1:0] m_tdata;
  logic m_tlast;
  logic [39:0] m_tuser;
  logic m_tvalid;
  logic m_tready;
  logic rep_valid;
  logic rep_ready;
  alf_report_t rep;
  logic drop_event;

  alf_encoder #(
      .CFG  (ALF_CFG_SHIP),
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

  always #1 clk = ~clk;

  // Test state
  int seed;
  int passed;
  int failed;
  int job_count;
  int gap_percent;
  int cod_stall_percent;
  int rep_stall_percent;
  int req_stall_percent;
  int drops_seen;
  int drops_expected;
  longint cycle;
  bit monitors_on;
  tb_job pending[$];
  tb_job taken[$];
  tb_job sources[$];
  tb_job outputs[$];
  alf_in_req_t requests[$];
  longint request_cycles[$];
  int request_numbers[$];
  int requests_since_reset;
  tb_job writers[$];
  tb_job writing;
  bit sweep_active;
  int written_last;
  int shared_buffers;
  longint last_beat_cycles[$];

  // Handshake trace on +trace=FILE, one line per transfer, to compare two runs cycle by cycle
  string trace_name;
  int trace_fd = 0;
  always @(posedge clk) begin
    if (trace_fd != 0) begin
      if (job_valid && job_ready) $fdisplay(trace_fd, "%0d job %08x", cycle, job.tag);
      if (req_valid && req_ready)
        $fdisplay(trace_fd, "%0d req %02x %02x", cycle, req.id, req.check);
      if (s_tvalid && s_tready) $fdisplay(trace_fd, "%0d bit %016x %0b", cycle, s_tdata, s_tlast);
      if (m_tvalid && m_tready) begin
        $fdisplay(trace_fd, "%0d cod %032x %010x %0b", cycle, m_tdata, m_tuser, m_tlast);
      end
      if (rep_valid && rep_ready)
        $fdisplay(trace_fd, "%0d rep %0d %0d", cycle, rep.rob_idx, rep.status);
    end
  end

  // Record one check
  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Compute the check word of a request number independently of the package helper
  function automatic logic [15:0] tb_check_word(logic [7:0] ep, int number);
    logic [7:0] reversed;
    for (int b = 0; b < 8; b++) reversed[b] = number[7-b];
    return {ep, reversed ^ 8'h5A ^ 8'(number >> 8)};
  endfunction

  // Word of the former 8-bit rule, which folded EPOCH into the byte of the ID
  function automatic logic [7:0] folded_word(logic [7:0] ep, int number);
    logic [7:0] reversed;
    for (int b = 0; b < 8; b++) reversed[b] = number[7-b];
    return ep ^ reversed ^ 8'h5A ^ 8'(number >> 8);
  endfunction

  function automatic logic [7:0] expected_status(tb_job t);
    case (t.kind)
      KIND_SHORT, KIND_CHANGE, KIND_END_CHANGE: return ST_INPUT_SHORT;
      KIND_LONG, KIND_LONG_LAST: return ST_INPUT_LONG;
      KIND_SKIP: return ST_INPUT_LABEL;
      KIND_TIMEOUT: return ST_INPUT_TIMEOUT;
      KIND_COLLIDE: return ST_ILV_COLLISION;
      default: return ST_OK;
    endcase
  endfunction

  function automatic int gcd(int a, int b);
    while (b != 0) begin
      int r;
      r = a % b;
      a = b;
      b = r;
    end
    return a;
  endfunction

  // Contention-free shifts for a P, or colliding ones on request
  function automatic void draw_shifts(int k, int p, bit collide, output int s[4]);
    int order[4];
    order = '{0, 1, 2, 3};
    order.shuffle();
    for (int l = 0; l < 4; l++) begin
      int residue;
      residue = ((order[l] - p * l) % 4 + 4) % 4;
      s[l] = 4 * $urandom_range(0, k / 4 - 1) + residue;
    end
    if (collide) s[1] = ((s[0] % 4 - p) % 4 + 4) % 4 + 4 * $urandom_range(0, k / 4 - 1);
  endfunction

  // Duo-binary shifts below K/2 that pass both rules: (P*l + S(l)) mod 4 one to one, and S(0),
  // S(3) and S(1), S(2) of one parity each, which holds when their residues differ in parity
  function automatic void draw_duo_shifts(int k, int p, bit collide, output int s[4]);
    int order[4];
    order = '{0, 1, 2, 3};
    do order.shuffle(); while ((order[0] + order[3]) % 2 == 0 || (order[1] + order[2]) % 2 == 0);
    for (int l = 0; l < 4; l++) begin
      int residue;
      residue = ((order[l] - p * l) % 4 + 4) % 4;
      s[l] = 4 * $urandom_range(0, k / 8 - 1) + residue;
    end
    if (collide) s[1] = ((s[0] % 4 - p) % 4 + 4) % 4 + 4 * $urandom_range(0, k / 8 - 1);
  endfunction

  // Random masks that keep the spec's rules: phase 0 kept, at most one empty phase
  function automatic alf_rate_t draw_rate(int choice);
    alf_rate_t rate;
    case (choice)
      0: rate = '{rep_code: 2'd0, data_mask: 16'h0001, parity_mask: 16'h0001, period: 5'd1};
      1: rate = '{rep_code: 2'd0, data_mask: 16'h007E, parity_mask: 16'h0083, period: 5'd8};
      2: rate = '{rep_code: 2'd0, data_mask: 16'hFEFE, parity_mask: 16'h0005, period: 5'd16};
      default: begin
        bit ok;
        do begin
          int period;
          int kept;
          int empty;
          period = $urandom_range(1, 16);
          rate.period = 5'(period);
          rate.data_mask = 16'($urandom) & 16'((1 << period) - 1);
          rate.parity_mask = 16'($urandom) & 16'((1 << period) - 1);
          if (choice == 4 && period > 2) begin
            int hole;
            hole = $urandom_range(1, period - 1);
            rate.data_mask[hole] = 1'b0;
            rate.parity_mask[hole] = 1'b0;
          end
          kept  = 0;
          empty = 0;
          for (int j = 0; j < period; j++) begin
            kept += int'(rate.data_mask[j]) + 2 * int'(rate.parity_mask[j]);
            if (!rate.data_mask[j] && !rate.parity_mask[j]) empty++;
          end
          ok = (rate.data_mask[0] || rate.parity_mask[0]) && empty <= 1 && (empty == 0 || kept >= period + 1);
          if (choice == 4) ok = ok && empty == 1;
        end while (!ok);
      end
    endcase
    return rate;
  endfunction

  // Expected port beats: the model's coded bits, each repeated REP times in a row
  function automatic void expect_stream(tb_job t);
    bit kept[$];
    int total;
    int port_beats;
    t.expected_data.delete();
    t.expected_count.delete();
    t.kept_bits = alf_dpi_enc_nbits(t.model);
    for (int b = 0; b < alf_dpi_enc_beats(t.model); b++) begin
      logic [COD_BEAT_W-1:0] data;
      for (int w = 0; w < 4; w++) data[32*w+:32] = alf_dpi_enc_beat_word(t.model, b, w);
      for (int k = 0; k < COD_BEAT_W && COD_BEAT_W * b + k < t.kept_bits; k++) begin
        kept.push_back(data[k]);
      end
    end
    total = t.rep * t.kept_bits;
    port_beats = (total + COD_BEAT_W - 1) / COD_BEAT_W;
    for (int b = 0; b < port_beats; b++) begin
      logic [COD_BEAT_W-1:0] data;
      data = '0;
      for (int k = 0; k < COD_BEAT_W; k++) begin
        if (COD_BEAT_W * b + k < total) data[k] = kept[(COD_BEAT_W*b+k)/t.rep];
      end
      t.expected_data.push_back(data);
      t.expected_count.push_back((b == port_beats - 1) ? total % COD_BEAT_W : 0);
    end
    t.coded_beats = port_beats;
    // Compare the model's own repeated stream with the expansion
    begin
      bit same;
      alf_dpi_enc_set_rep(t.model, t.rep);
      same = (alf_dpi_enc_nbits(t.model) == total) && (alf_dpi_enc_beats(t.model) == port_beats);
      for (int b = 0; b < port_beats && same; b++) begin
        logic [COD_BEAT_W-1:0] data;
        for (int w = 0; w < 4; w++) data[32*w+:32] = alf_dpi_enc_beat_word(t.model, b, w);
        same = (data == t.expected_data[b]) &&
            (alf_dpi_enc_beat_count(t.model, b) == t.expected_count[b]);
      end
      check(same, $sformatf(
            "model stream of job %0d at REP %0d equals the expansion", t.index, t.rep));
    end
  endfunction

  // Build a job and its model; K must not be a multiple of 7
  function automatic tb_job make_job(int k, int rate_choice, kind_e kind, int p = -1,
                                     int s_fixed[4] = '{-1, -1, -1, -1});
    return build_job(k, draw_rate(rate_choice), kind, 1, p, s_fixed);
  endfunction

  function automatic tb_job make_rep_job(int k, int rate_choice, kind_e kind, int rep);
    return build_job(k, draw_rate(rate_choice), kind, rep, -1, '{-1, -1, -1, -1});
  endfunction

  function automatic tb_job make_duo_job(int k, int rate_choice, kind_e kind, int rep = 1,
                                         int p = -1, int s_fixed[4] = '{-1, -1, -1, -1});
    return build_job(k, draw_rate(rate_choice), kind, rep, p, s_fixed, CODE_DUO);
  endfunction

  function automatic tb_job build_job(int k, alf_rate_t rate, kind_e kind, int rep, int p,
                                      int s_fixed[4], logic [CODE_W-1:0] code = CODE_BINARY);
    tb_job t;
    int s[4];
    int status;
    t = new();
    t.index = job_count++;
    t.kind = kind;
    t.rep = rep;
    t.beats = k / 64;
    t.buf_id = -1;
    if (p < 0 && code == CODE_DUO) begin
      do p = $urandom_range(1, k / 2 - 1); while (gcd(p, k) != 1);
    end else if (p < 0) begin
      do p = $urandom_range(1, k - 1); while (gcd(p, k) != 1);
    end
    if (s_fixed[0] >= 0) s = s_fixed;
    else if (code == CODE_DUO) draw_duo_shifts(k, p, kind == KIND_COLLIDE, s);
    else draw_shifts(k, p, kind == KIND_COLLIDE, s);
    t.job = '0;
    t.job.qid = 2'($urandom);
    t.job.rob_idx = 4'($urandom);
    t.job.tag = $urandom;
    t.job.k = K_W'(k);
    t.job.code = code;
    t.job.pset = 4'($urandom);
    t.job.rate = rate;
    t.job.rate.rep_code = 2'(rep - 1);
    t.job.p = P_W'(p);
    for (int l = 0; l < 4; l++) t.job.s[l] = P_W'(s[l]);
    t.model = alf_dpi_enc_new(
        k,
        p,
        s[0],
        s[1],
        s[2],
        s[3],
        int'(t.job.rate.data_mask),
        int'(t.job.rate.parity_mask),
        int'(t.job.rate.period),
        0,
        0
    );
    alf_dpi_enc_set_code(t.model, int'(code));
    alf_dpi_enc_random(t.model, $urandom);
    status = alf_dpi_enc_run(t.model);
    if (kind == KIND_COLLIDE) check(status == ST_ILV_COLLISION, "model sees the collision");
    else begin
      check(status == ST_OK, $sformatf(
            "model encodes job %0d, code %0d (status %0d)", t.index, code, status));
      expect_stream(t);
    end
    t.cut = $urandom_range(1, t.beats - 1);
    return t;
  endfunction

  // Job port
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && monitors_on && job_valid && job_ready) begin
      tb_job t;
      t = pending.pop_front();
      t.buf_id = int'(u_dut.free_buf);
      // Count a buffer taken while a job of another REP from it still has beats to send
      if (t.kind != KIND_COLLIDE) begin
        foreach (outputs[i]) begin
          if (outputs[i].buf_id == t.buf_id && outputs[i].rep != t.rep) shared_buffers++;
        end
      end
      taken.push_back(t);
      if (t.kind != KIND_COLLIDE) sources.push_back(t);
      if (expected_status(t) == ST_OK) outputs.push_back(t);
      job_valid <= 1'b0;
    end
    if (monitors_on && pending.size() != 0 && !(job_valid && !job_ready) && $urandom_range(
            0, 3
        ) != 0) begin
      job <= pending[0].job;
      job_valid <= 1'b1;
    end
  end

  // Request channel
  always @(posedge clk) begin
    if (!rst_n) requests_since_reset <= 0;
    else if (req_valid && req_ready) begin
      if (monitors_on) begin
        requests.push_back(req);
        request_cycles.push_back(cycle);
        request_numbers.push_back(requests_since_reset);
      end
      requests_since_reset <= requests_since_reset + 1;
    end
    req_ready <= ($urandom_range(0, 99) >= req_stall_percent);
  end

  // Coded stream against the model
  always @(posedge clk) begin
    if (rst_n && monitors_on && m_tvalid && m_tready) begin
      if (outputs.size() == 0) check(1'b0, "coded beat without a good job");
      else begin
        tb_job t;
        int b;
        logic [COD_BEAT_W-1:0] expected;
        t = outputs[0];
        b = t.seen_beats;
        expected = (b < t.coded_beats) ? t.expected_data[b] : '0;
        if (b >= t.coded_beats || m_tdata != expected || m_tuser[39:32] != 8'(t.expected_count[b]) ||
            m_tuser[31:0] != t.job.tag || m_tlast != (b == t.coded_beats - 1)) begin
          check(1'b0, $sformatf(
                "job %0d REP %0d beat %0d of %0d: count %0d last %0b tag %08x, expected count %0d tag %08x%s",
                t.index,
                t.rep,
                b,
                t.coded_beats,
                m_tuser[39:32],
                m_tlast,
                m_tuser[31:0],
                (b < t.coded_beats) ? t.expected_count[b] : -1,
                t.job.tag,
                (m_tdata != expected) ? ", data differs" : ""
                ));
        end
        t.seen_beats++;
        if (m_tlast || t.seen_beats == t.coded_beats) begin
          check(t.seen_beats == t.coded_beats, $sformatf(
                "job %0d coded stream of %0d beats", t.index, t.coded_beats));
          last_beat_cycles.push_back(cycle);
          void'(outputs.pop_front());
        end
      end
    end
    m_tready <= ($urandom_range(0, 99) >= cod_stall_percent);
  end

  // Reports in intake order
  always @(posedge clk) begin
    if (rst_n && monitors_on && rep_valid && rep_ready) begin
      if (taken.size() == 0) check(1'b0, $sformatf("report without a job, status %0d", rep.status));
      else begin
        tb_job t;
        t = taken.pop_front();
        check(
            rep.qid == t.job.qid && rep.rob_idx == t.job.rob_idx && !rep.engine_valid &&
              rep.status == expected_status(
            t) && rep.iterations == '0 && rep.clip_count == '0 && rep.nonzero_count == '0,
            $sformatf(
            "report of job %0d (K %0d, kind %s): status %0d, expected %0d",
            t.index,
            t.job.k,
            t.kind.name(),
            rep.status,
            expected_status(
                t
            )
            ));
        if (expected_status(t) == ST_OK)
          check(t.seen_beats == t.coded_beats, $sformatf(
                "job %0d reported before its last beat", t.index));
      end
    end
    rep_ready <= ($urandom_range(0, 99) >= rep_stall_percent);
  end

  always @(posedge clk) begin
    if (rst_n && monitors_on && drop_event) drops_seen++;
  end

  // Every buffer write lands in the rows of its own job, so a beat past K/64 is never written
  always @(posedge clk) begin
    if (rst_n && monitors_on && u_dut.wr_valid) begin
      if (u_dut.wr_first) begin
        if (writers.size() == 0) check(1'b0, "buffer write without a packet");
        else writing = writers.pop_front();
      end
      if (writing != null) begin
        check(int'(u_dut.wr_row) < writing.beats, $sformatf(
              "job %0d writes row %0d of its %0d", writing.index, u_dut.wr_row, writing.beats));
        if (int'(u_dut.wr_row) == writing.beats - 1) written_last++;
      end
    end
  end

  // Outputs stay low in reset and in the first cycle after it
  logic rst_q;
  always @(posedge clk) begin
    rst_q <= rst_n;
    if ((!rst_n || !rst_q) && cycle > 0) begin
      if (job_ready || req_valid || s_tready || m_tvalid || rep_valid) begin
        check(1'b0, "an output is high in reset or in the first cycle after it");
      end
    end
  end

  // Send one beat with random gaps ahead of it
  task automatic send_beat(logic [BIT_BEAT_W-1:0] data, bit last, logic [REQ_USER_W-1:0] user);
    while ($urandom_range(
        0, 99
    ) < gap_percent) begin
      s_tvalid <= 1'b0;
      @(posedge clk);
    end
    s_tvalid <= 1'b1;
    s_tdata  <= data;
    s_tlast  <= last;
    s_tuser  <= user;
    @(posedge clk);
    while (!s_tready) @(posedge clk);
  endtask

  task automatic stream_idle(int cycles);
    s_tvalid <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic send_range(tb_job t, int first, int count, bit with_last,
                            logic [REQ_USER_W-1:0] user);
    for (int n = first; n < first + count; n++) begin
      send_beat(alf_dpi_enc_in_word(t.model, n % t.beats), with_last && n == first + count - 1,
                user);
    end
  endtask

  // Check a request against its job and its number since reset
  function automatic void check_request(tb_job t, alf_in_req_t r, int number);
    check(r.id == 8'(number) && r.check == tb_check_word(epoch, number) && r.tag == t.job.tag &&
          r.qid == t.job.qid, $sformatf(
          "request %0d of job %0d: id %0d check %04x tag %08x", number, t.index, r.id, r.check,
          r.tag));
  endfunction

  // Answer every request with the packet its job's kind calls for
  task automatic drive_stream();
    forever begin
      tb_job t;
      alf_in_req_t r;
      logic [REQ_USER_W-1:0] user;
      // Lower TVALID only when there is nothing to send, because two NBAs to it in one step may be reordered
      if (sweep_active || sources.size() == 0 || requests.size() == 0) begin
        s_tvalid <= 1'b0;
        while (sweep_active || sources.size() == 0 || requests.size() == 0) @(posedge clk);
      end
      t = sources.pop_front();
      r = requests.pop_front();
      void'(request_cycles.pop_front());
      check_request(t, r, request_numbers.pop_front());
      if (t.kind != KIND_SKIP && !(t.kind == KIND_SHORT && t.cut == 1)) writers.push_back(t);
      user = {r.check, r.id};
      case (t.kind)
        KIND_GOOD: send_range(t, 0, t.beats, 1'b1, user);
        KIND_SHORT: send_range(t, 0, t.cut, 1'b1, user);
        KIND_LONG: send_range(t, 0, t.beats + t.cut, 1'b1, user);
        KIND_LONG_LAST: begin
          send_range(t, 0, t.beats, 1'b0, user);
          send_range(t, 0, 1, 1'b1, user);
        end
        KIND_CHANGE: begin
          send_range(t, 0, t.cut, 1'b0, user);
          send_range(t, t.cut, t.beats - t.cut, 1'b1, {r.check, r.id + 8'd77});
          drops_expected++;
        end
        KIND_BAD_CHECK: begin
          send_range(t, 0, t.beats, 1'b1, {~r.check, r.id});
          drops_expected++;
          send_range(t, 0, t.beats, 1'b1, user);
        end
        KIND_UNKNOWN: begin
          send_range(t, 0, 2, 1'b1, {tb_check_word(epoch, int'(r.id + 8'd100)), r.id + 8'd100});
          drops_expected++;
          send_range(t, 0, t.beats, 1'b1, user);
        end
        KIND_SKIP: ;
        KIND_STALL: begin
          send_range(t, 0, t.cut, 1'b0, user);
          stream_idle(TIMEOUT_CYCLES - 100);
          send_range(t, t.cut, t.beats - t.cut, 1'b1, user);
        end
        KIND_TIMEOUT: begin
          send_range(t, 0, t.cut, 1'b0, user);
          stream_idle(TIMEOUT_CYCLES + 20);
          send_range(t, t.cut, t.beats - t.cut, 1'b1, user);
          drops_expected++;
        end
        KIND_END_CHANGE: begin
          send_range(t, 0, t.beats, 1'b0, user);
          send_range(t, 0, 1, 1'b1, {r.check, r.id + 8'd77});
          drops_expected++;
        end
        default: ;
      endcase
    end
  endtask

  // Wait until every job has reported
  task automatic drain(string phase);
    int cycles;
    cycles = 0;
    while ((pending.size() != 0 || taken.size() != 0 || outputs.size() != 0) && cycles < DRAIN_LIMIT) begin
      @(posedge clk);
      cycles++;
    end
    check(cycles < DRAIN_LIMIT, $sformatf(
          "%s finished (%0d pending, %0d unreported, %0d unsent)",
          phase,
          pending.size(),
          taken.size(),
          outputs.size()
          ));
    $display("%s: done after %0d cycles", phase, cycles);
    repeat (10) @(posedge clk);
  endtask

  // K of up to 128 * blocks, never a multiple of 7
  function automatic int draw_k(int blocks);
    int k;
    do k = 128 * $urandom_range(1, blocks); while (k % 7 == 0);
    return k;
  endfunction

  function automatic void add(tb_job t);
    pending.push_back(t);
  endfunction

  // Kinds that keep every outcome well defined: a skipped job needs a good packet behind it
  function automatic kind_e draw_kind(kind_e previous);
    kind_e kind;
    int pick;
    if (previous == KIND_SKIP) return KIND_GOOD;
    pick = $urandom_range(0, 19);
    case (pick)
      0: kind = KIND_SHORT;
      1: kind = KIND_LONG;
      2: kind = KIND_LONG_LAST;
      3: kind = KIND_CHANGE;
      4: kind = KIND_BAD_CHECK;
      5: kind = KIND_UNKNOWN;
      6: kind = KIND_SKIP;
      7: kind = KIND_COLLIDE;
      default: kind = KIND_GOOD;
    endcase
    return kind;
  endfunction

  // Directed and random jobs
  task automatic run_functional();
    int residues[6] = '{128, 256, 384, 512, 640, 768};
    int reference_s[4] = '{3, 13, 27, 5};
    kind_e kind;

    $display("phase: every K residue mod 7, R = 1/3, 2/3, 8/9");
    foreach (residues[i]) begin
      for (int r = 0; r < 3; r++) add(make_job(residues[i], r, KIND_GOOD));
    end
    add(make_job(8192, 0, KIND_GOOD));
    add(make_job(8192, 2, KIND_GOOD));
    drain("residues");

    $display("phase: reference interleaver P = 9, S = [3, 13, 27, 5] at K = 128");
    for (int r = 0; r < 3; r++) add(make_job(128, r, KIND_GOOD, 9, reference_s));
    drain("reference interleaver");

    $display("phase: masks with an empty phase and random masks");
    for (int n = 0; n < 12; n++) add(make_job(draw_k(20), (n < 6) ? 4 : 3, KIND_GOOD));
    drain("masks");

    $display("phase: permutation that is not contention-free");
    add(make_job(256, 0, KIND_GOOD));
    add(make_job(256, 0, KIND_COLLIDE));
    add(make_job(384, 1, KIND_GOOD));
    add(make_job(128, 0, KIND_COLLIDE));
    drain("collision");

    $display("phase: stall mid-packet, timeout, TUSER change");
    add(make_job(1024, 1, KIND_STALL));
    add(make_job(512, 0, KIND_GOOD));
    add(make_job(1024, 2, KIND_TIMEOUT));
    add(make_job(640, 0, KIND_GOOD));
    add(make_job(768, 0, KIND_CHANGE));
    add(make_job(256, 2, KIND_GOOD));
    drain("stall");

    $display("phase: mislabeled, unknown, short, long and skipped packets");
    add(make_job(256, 0, KIND_BAD_CHECK));
    add(make_job(384, 1, KIND_UNKNOWN));
    add(make_job(512, 2, KIND_SHORT));
    add(make_job(640, 0, KIND_LONG));
    add(make_job(256, 0, KIND_LONG_LAST));
    add(make_job(768, 1, KIND_SKIP));
    add(make_job(128, 0, KIND_GOOD));
    add(make_job(128, 2, KIND_GOOD));
    drain("protocol errors");

    $display("phase: every beat without TLAST, then a TUSER change; beats past K/64 are not written");
    add(make_job(512, 0, KIND_END_CHANGE));
    add(make_job(256, 1, KIND_GOOD));
    add(make_job(1024, 2, KIND_LONG));
    add(make_job(384, 0, KIND_LONG_LAST));
    add(make_job(8192, 0, KIND_LONG_LAST));
    add(make_job(8192, 1, KIND_LONG));
    add(make_job(128, 0, KIND_GOOD));
    written_last = 0;
    drain("end without TLAST and long packets");
    check(written_last == 7, $sformatf("%0d of 7 jobs wrote their last row", written_last));

    $display("phase: random jobs with gaps and backpressure");
    gap_percent = 15;
    cod_stall_percent = 40;
    rep_stall_percent = 30;
    req_stall_percent = 20;
    kind = KIND_GOOD;
    for (int n = 0; n < 40; n++) begin
      kind = draw_kind(kind);
      add(make_job(draw_k(24), $urandom_range(0, 4), kind));
    end
    if (kind == KIND_SKIP) add(make_job(128, 0, KIND_GOOD));
    drain("random");
    gap_percent = 0;
    cod_stall_percent = 0;
    rep_stall_percent = 0;
    req_stall_percent = 0;
  endtask

  // Assert reset and forget every job in flight
  task automatic enter_reset();
    rst_n <= 1'b0;
    monitors_on = 1'b0;
    @(posedge clk);
    pending.delete();
    taken.delete();
    sources.delete();
    outputs.delete();
    requests.delete();
    request_cycles.delete();
    request_numbers.delete();
    writers.delete();
    writing = null;
    s_tvalid <= 1'b0;
    job_valid <= 1'b0;
  endtask

  // Reset while blocks are in every stage, then a job offered in the first cycle after reset
  task automatic run_reset(process stream);
    $display("phase: reset in mid-encode");
    cod_stall_percent = 30;
    for (int n = 0; n < 4; n++) add(make_job(8192, 0, KIND_GOOD));
    while (!(m_tvalid && outputs.size() != 0 && outputs[0].seen_beats > 20)) @(posedge clk);
    stream.kill();
    enter_reset();
    epoch <= epoch + 8'd1;
    repeat (4) @(posedge clk);
    cod_stall_percent = 0;
    monitors_on = 1'b1;
    add(make_job(256, 1, KIND_GOOD));
    add(make_job(8192, 2, KIND_GOOD));
    job <= pending[0].job;
    job_valid <= 1'b1;
    rst_n <= 1'b1;

    // Offer a beat of the old epoch in the first cycle after reset; it must be drained
    send_beat(64'h0123_4567_89AB_CDEF, 1'b1, {tb_check_word(epoch - 8'd1, 8'd0), 8'd0});
    drops_expected++;
    fork
      drive_stream();
    join_none
    drain("after reset");
  endtask

  // A request with ID 0 is issued after 256 others and its packet held over a reset. The new
  // EPOCH is chosen so that an 8-bit folded word would give the first request after reset the
  // same ID and word. The held packet must be drained and counted, and the new job of the same
  // K and rate must encode its own bits.
  task automatic run_reset_epoch();
    tb_job held;
    tb_job next;
    alf_in_req_t r;
    int held_number;
    logic [REQ_USER_W-1:0] held_user;
    logic [7:0] old_epoch;
    int pads;
    int drops_before;

    // Take the request number to a multiple of 256 with short jobs
    pads = (256 - requests_since_reset % 256) % 256;
    if (requests_since_reset + pads == 0) pads = 256;
    $display("phase: reset with a held packet of an earlier epoch, %0d short jobs first", pads);
    for (int n = 0; n < pads; n++) add(make_job(128, 2, KIND_GOOD));
    drain("short jobs");

    // Take the held job's request and send nothing for it
    sweep_active  = 1'b1;
    input_timeout = '1;
    add(make_job(1024, 0, KIND_GOOD));
    while (requests.size() == 0) @(negedge clk);
    held = sources.pop_front();
    r = requests.pop_front();
    void'(request_cycles.pop_front());
    held_number = request_numbers.pop_front();
    check_request(held, r, held_number);
    held_user = {r.check, r.id};
    old_epoch = epoch;

    // Reset with the held request outstanding
    enter_reset();
    epoch <= old_epoch ^ 8'(held_number >> 8);
    input_timeout = 24'(TIMEOUT_CYCLES);
    repeat (4) @(posedge clk);
    monitors_on = 1'b1;
    rst_n <= 1'b1;

    // Send the held packet ahead of the new job's own one
    add(make_job(1024, 0, KIND_GOOD));
    while (requests.size() == 0) @(negedge clk);
    next = sources.pop_front();
    r = requests.pop_front();
    void'(request_cycles.pop_front());
    check_request(next, r, request_numbers.pop_front());
    check(r.id == 8'(held_number) && folded_word(old_epoch, held_number) == folded_word(
          epoch, int'(r.id)) && next.beats == held.beats, $sformatf(
          "request %0d of EPOCH %02x and request %0d of EPOCH %02x share ID and folded word",
          held_number,
          old_epoch,
          r.id,
          epoch
          ));
    check({r.check, r.id} != held_user, $sformatf(
          "held TUSER %06x differs from the new request's %06x", held_user, {r.check, r.id}));
    writers.push_back(next);
    drops_before = drops_seen;
    send_range(held, 0, held.beats, 1'b1, held_user);
    drops_expected++;
    send_range(next, 0, next.beats, 1'b1, {r.check, r.id});
    s_tvalid <= 1'b0;
    drain("reset with a held packet of an earlier epoch");
    check(drops_seen == drops_before + 1, $sformatf(
          "held packet of an earlier epoch: %0d drained packets counted, expected 1",
          drops_seen - drops_before
          ));
    sweep_active = 1'b0;
  endtask

  // Back-to-back K = 8,192 blocks, cycles between last beats once the pipeline is full
  task automatic run_throughput(int rate_choice, string name, int rep,
                                codes_e codes = CODES_BINARY);
    longint first;
    longint span;
    int blocks;
    int port_beats;
    real rate;
    real measured;
    real bound;
    string verdict;
    string label;
    case (codes)
      CODES_DUO: label = "duo-binary, ";
      CODES_ALTERNATE: label = "binary and duo-binary in turn, ";
      default: label = "";
    endcase
    $display("phase: throughput at K = 8192, %sR = %s masks, REP = %0d", label, name, rep);
    last_beat_cycles.delete();
    for (int n = 0; n < THROUGHPUT_JOBS; n++) begin
      if (codes == CODES_DUO || (codes == CODES_ALTERNATE && n % 2 == 1)) begin
        add(make_duo_job(8192, rate_choice, KIND_GOOD, rep));
      end else begin
        add(make_rep_job(8192, rate_choice, KIND_GOOD, rep));
      end
    end
    port_beats = pending[0].coded_beats;
    rate = 8192.0 / real'(rep * pending[0].kept_bits);
    drain($sformatf("throughput %s%s REP %0d", label, name, rep));
    blocks = last_beat_cycles.size() - 3;
    first = last_beat_cycles[2];
    span = last_beat_cycles[last_beat_cycles.size()-1] - first;
    measured = 8192.0 * CLOCK_GHZ * blocks / real'(span);
    bound = COD_BEAT_W * CLOCK_GHZ * rate;
    verdict = (measured >= TARGET_GBPS) ? "met" : "not met, bound by the coded stream";
    $display(
        "throughput %sR = %s masks, REP = %0d (R = %0.4f): %0.1f cycles per K = 8192 block over %0d blocks, %0.2f Gb/s at 533 MHz, stream bound %0.2f Gb/s (%0d beats per block), target %0.0f Gb/s %s",
        label, name, rep, rate, real'(span) / blocks, blocks, measured, bound, port_beats,
        TARGET_GBPS, verdict);
    // Below the target the stream must be busy in every cycle, so that only the port limits
    if (bound >= TARGET_GBPS) begin
      check(span <= longint'(BLOCK_BUDGET) * blocks, $sformatf(
            "%sR = %s, REP = %0d: %0d cycles per block, budget %0d",
            label,
            name,
            rep,
            span / blocks,
            BLOCK_BUDGET
            ));
    end else begin
      check(span <= longint'(port_beats) * blocks, $sformatf(
            "%sR = %s, REP = %0d: %0d cycles per block, stream bound %0d",
            label,
            name,
            rep,
            span / blocks,
            port_beats
            ));
    end
  endtask

  // Hold TVALID low until cycle target, checking that the stream stays ready meanwhile
  task automatic idle_until(longint target, string what);
    bit ready_low;
    ready_low = 1'b0;
    if (cycle < target) s_tvalid <= 1'b0;
    while (cycle < target) begin
      if (!s_tready) ready_low = 1'b1;
      @(negedge clk);
    end
    check(!ready_low, $sformatf("%s: s_tready stays high while no beat is offered", what));
  endtask

  // One job whose first beat comes first_delay cycles after its request and whose beat cut
  // comes stall cycles after the beat before it; a delay above the limit times out.
  // With junk, a packet of an unknown ID fills the cycles ahead of the first beat.
  task automatic sweep_job(int limit, int first_delay, int stall, bit junk = 1'b0);
    tb_job t;
    alf_in_req_t r;
    longint handshake;
    logic [REQ_USER_W-1:0] user;
    bit late;
    string what;
    late = (first_delay > limit) || (stall > limit);
    what = $sformatf(
        "INPUT_TIMEOUT %0d, first beat after %0d%s, stall %0d",
        limit,
        first_delay,
        junk ? " behind a drained packet" : "",
        stall
    );
    t = make_job(256, 0, late ? KIND_TIMEOUT : KIND_GOOD);
    t.cut = 2;
    add(t);
    while (requests.size() == 0) @(negedge clk);
    check(sources.size() == 1, {what, ": one job taken"});
    t = sources.pop_front();
    r = requests.pop_front();
    handshake = request_cycles.pop_front();
    check_request(t, r, request_numbers.pop_front());
    if (first_delay <= limit) writers.push_back(t);
    user = {r.check, r.id};

    if (junk && first_delay > 1) begin
      logic [7:0] other;
      other = r.id + 8'd100;
      for (int n = 0; n < first_delay - 1; n++) begin
        send_beat(64'(n), n == first_delay - 2, {tb_check_word(epoch, other), other});
      end
      drops_expected++;
    end
    idle_until(handshake + first_delay, what);
    if (stall == 0) begin
      send_range(t, 0, t.beats, 1'b1, user);
    end else begin
      send_range(t, 0, t.cut, 1'b0, user);
      idle_until(cycle + stall, what);
      send_range(t, t.cut, t.beats - t.cut, 1'b1, user);
    end
    s_tvalid <= 1'b0;
    if (late) drops_expected++;
    drain(what);
  endtask

  // First-beat delay and mid-packet stall around the limit
  task automatic run_timeout_sweep();
    int limits[4] = '{1, 2, 4, TIMEOUT_CYCLES};
    $display("phase: timeout sweep around INPUT_TIMEOUT = 1, 2, 4 and %0d", TIMEOUT_CYCLES);
    sweep_active = 1'b1;
    foreach (limits[i]) begin
      input_timeout = 24'(limits[i]);
      for (int d = (limits[i] > 1) ? limits[i] - 1 : 1; d <= limits[i] + 2; d++) begin
        sweep_job(limits[i], d, 0);
        sweep_job(limits[i], 1, d);
        if (limits[i] == 2 || limits[i] == 4) sweep_job(limits[i], d, 0, 1'b1);
      end
    end
    input_timeout = 24'(TIMEOUT_CYCLES);
    sweep_active  = 1'b0;
  endtask

  // Blocks whose coded length is a whole number of beats, so the last beat is full
  task automatic run_full_beats();
    int sizes[2] = '{8192, 1024};
    int stalls[2] = '{0, 40};
    string rates[3] = '{"1/3", "2/3", "8/9"};
    foreach (stalls[b]) begin
      $display("phase: full last beat, K = 8192 and 1024, coded-stream stall %0d%%", stalls[b]);
      cod_stall_percent = stalls[b];
      foreach (sizes[i]) begin
        for (int r = 0; r < 3; r++) begin
          tb_job t;
          t = make_job(sizes[i], r, KIND_GOOD);
          check(t.expected_count[t.coded_beats-1] == 0, $sformatf(
                "K = %0d, R = %s ends on a full beat", sizes[i], rates[r]));
          add(t);
        end
      end
      drain($sformatf("full last beat, stall %0d%%", stalls[b]));
    end
    cod_stall_percent = 0;
  endtask

  // K = 128 and 8,192 on the 1/3 and 8/9 masks at every REP, with backpressure
  task automatic run_rep_sizes();
    int sizes  [2] = '{128, 8192};
    int choices[2] = '{0, 2};
    $display("phase: K = 128 and 8192, R = 1/3 and 8/9 masks, REP 1 to 4, coded-stream stall 30%%");
    cod_stall_percent = 30;
    foreach (sizes[i]) begin
      foreach (choices[c]) begin
        for (int rep = 1; rep <= REP_MAX; rep++) begin
          add(make_rep_job(sizes[i], choices[c], KIND_GOOD, rep));
        end
      end
    end
    drain("REP 1 to 4");
    cod_stall_percent = 0;
  endtask

  // Kept bits of a block, counted over whole periods and the phases left over
  function automatic int kept_count(int k, alf_rate_t rate);
    int period;
    int per_period;
    int rest;
    period = int'(rate.period);
    per_period = 0;
    rest = 0;
    for (int j = 0; j < period; j++) begin
      int kept;
      kept = int'(rate.data_mask[j]) + 2 * int'(rate.parity_mask[j]);
      per_period += kept;
      if (j < k % period) rest += kept;
    end
    return (k / period) * per_period + rest;
  endfunction

  // Last FIFO beats of c bits whose REP*c bits end within port beat n, partly filled or full
  task automatic run_last_beats();
    int target_rep[$];
    int target_beats[$];
    bit target_full[$];
    int stalls[2] = '{0, 40};
    for (int rep = 1; rep <= REP_MAX; rep++) begin
      for (int n = 1; n <= rep; n++) begin
        target_rep.push_back(rep);
        target_beats.push_back(n);
        target_full.push_back(1'b0);
        // A full last port beat needs c = 128n/REP below 128
        if (n < rep && (COD_BEAT_W * n) % rep == 0) begin
          target_rep.push_back(rep);
          target_beats.push_back(n);
          target_full.push_back(1'b1);
        end
      end
    end
    foreach (stalls[b]) begin
      $display("phase: last FIFO beat over 1 to REP port beats, coded-stream stall %0d%%",
               stalls[b]);
      cod_stall_percent = stalls[b];
      foreach (target_rep[i]) begin
        bit found;
        found = 1'b0;
        for (int tries = 0; tries < SEARCH_LIMIT && !found; tries++) begin
          int k;
          int c;
          int total;
          alf_rate_t rate;
          k = draw_k(20);
          rate = draw_rate(3);
          c = kept_count(k, rate) % COD_BEAT_W;
          total = target_rep[i] * c;
          if (c != 0 && (total + COD_BEAT_W - 1) / COD_BEAT_W == target_beats[i] &&
              ((total % COD_BEAT_W) == 0) == target_full[i]) begin
            tb_job t;
            t = build_job(k, rate, KIND_GOOD, target_rep[i], -1, '{-1, -1, -1, -1});
            check(t.kept_bits % COD_BEAT_W == c, $sformatf(
                  "job %0d: the model keeps %0d bits, the masks give %0d", t.index, t.kept_bits, c
                  ));
            add(t);
            found = 1'b1;
          end
        end
        check(found, $sformatf(
              "masks found for REP %0d, last FIFO beat over %0d port beats%s",
              target_rep[i],
              target_beats[i],
              target_full[i] ? ", full" : ""
              ));
      end
      drain($sformatf("last FIFO beats, stall %0d%%", stalls[b]));
    end
    cod_stall_percent = 0;
  endtask

  // Jobs of different REP back to back, with the coded stream held so that a job's beats wait
  // in the FIFO while its buffer already holds the next job
  task automatic run_mixed_rep();
    int reps [10] = '{4, 2, 1, 3, 1, 2, 4, 1, 3, 2};
    int sizes[10] = '{128, 128, 256, 128, 384, 256, 128, 640, 128, 256};
    $display("phase: back-to-back jobs of different REP behind a held coded stream");
    shared_buffers = 0;
    cod_stall_percent = 100;
    foreach (reps[n]) add(make_rep_job(sizes[n], n % 3, KIND_GOOD, reps[n]));
    repeat (3000) @(posedge clk);
    check(
        shared_buffers != 0, $sformatf(
        "%0d buffers taken while a job of another REP from them still waits to send", shared_buffers
        ));
    cod_stall_percent = 0;
    drain("different REP back to back");

    $display("phase: back-to-back jobs of random REP, coded-stream stall 60%%");
    shared_buffers = 0;
    cod_stall_percent = 60;
    for (int n = 0; n < 24; n++)
      add(make_rep_job(draw_k(6), $urandom_range(0, 4), KIND_GOOD, $urandom_range(1, REP_MAX)));
    drain("random REP back to back");
    $display("%0d buffers taken while a job of another REP from them still waited to send",
             shared_buffers);
    cod_stall_percent = 0;
  endtask

  // Hold the coded stream for a number of cycles and check that no beat leaves
  task automatic hold_coded(int cycles);
    int seen;
    int moved;
    cod_stall_percent = 100;
    @(posedge clk);
    seen  = 0;
    moved = 0;
    foreach (outputs[i]) seen += outputs[i].seen_beats;
    repeat (cycles) @(posedge clk);
    foreach (outputs[i]) moved += outputs[i].seen_beats;
    check(moved == seen && m_tvalid, $sformatf(
          "coded stream held for %0d cycles with a beat waiting", cycles));
    cod_stall_percent = 0;
  endtask

  task automatic run_long_backpressure();
    tb_job second;
    $display("phase: long coded-stream backpressure at K = 8192, REP 3, 4, 1 and 2");
    add(make_rep_job(8192, 0, KIND_GOOD, 3));
    second = make_rep_job(8192, 2, KIND_GOOD, 4);
    add(second);
    add(make_rep_job(2048, 1, KIND_GOOD, 1));
    add(make_rep_job(8192, 0, KIND_GOOD, 2));
    while (!(outputs.size() != 0 && outputs[0].seen_beats > 100)) @(posedge clk);
    hold_coded(3000);
    while (!(outputs.size() != 0 && outputs[0] == second && second.seen_beats > 3)) @(posedge clk);
    hold_coded(3000);
    cod_stall_percent = 70;
    drain("long backpressure");
    cod_stall_percent = 0;
  endtask

  // Random jobs of every REP with input faults, gaps and backpressure
  task automatic run_random_rep();
    kind_e kind;
    $display("phase: random jobs at REP 1 to 4 with gaps and backpressure");
    gap_percent = 15;
    cod_stall_percent = 40;
    rep_stall_percent = 30;
    req_stall_percent = 20;
    kind = KIND_GOOD;
    for (int n = 0; n < 40; n++) begin
      kind = draw_kind(kind);
      add(make_rep_job(draw_k(24), $urandom_range(0, 4), kind, $urandom_range(1, REP_MAX)));
    end
    if (kind == KIND_SKIP) add(make_job(128, 0, KIND_GOOD));
    drain("random REP");
    gap_percent = 0;
    cod_stall_percent = 0;
    rep_stall_percent = 0;
    req_stall_percent = 0;
  endtask

  // K of up to 128 * blocks that a duo-binary job may have with 32 lanes: no odd multiple of 128
  // above K_max/2
  function automatic int draw_duo_k(int blocks);
    int k;
    do begin
      k = 128 * $urandom_range(1, blocks);
    end while (k % 7 == 0 || (k > DUO_K_HALF && (k / 128) % 2 == 1));
    return k;
  endfunction

  // Mark a point of the handshake trace
  function automatic void trace_mark(string what);
    if (trace_fd != 0) $fdisplay(trace_fd, "mark %s", what);
  endfunction

  // Duo-binary jobs alone, then mixed with binary ones
  task automatic run_duo();
    int residues[6] = '{128, 256, 384, 512, 640, 768};
    int sizes[4] = '{1024, 1152, 3968, 8192};
    int reference_s[4] = '{3, 13, 27, 5};
    int mixed_sizes[5] = '{128, 1024, 1152, 3968, 8192};
    kind_e kind;

    trace_mark("duo-binary");
    $display("phase: duo-binary, every (K/2) mod 7, R = 1/3, 2/3, 8/9");
    foreach (residues[i]) begin
      for (int r = 0; r < 3; r++) add(make_duo_job(residues[i], r, KIND_GOOD));
    end
    drain("duo-binary residues");

    $display(
        "phase: duo-binary reference interleaver P = 9, S = [3, 13, 27, 5] at K = 128, REP 1 and 2");
    for (int rep = 1; rep <= 2; rep++) begin
      for (int r = 0; r < 3; r++) add(make_duo_job(128, r, KIND_GOOD, rep, 9, reference_s));
    end
    drain("duo-binary reference interleaver");

    $display("phase: duo-binary K = 1024, 1152, 3968, 8192, R = 1/3, 2/3, 8/9, REP 1 and 2");
    foreach (sizes[i]) begin
      for (int rep = 1; rep <= 2; rep++) begin
        for (int r = 0; r < 3; r++) add(make_duo_job(sizes[i], r, KIND_GOOD, rep));
      end
    end
    drain("duo-binary sizes");

    $display("phase: binary and duo-binary jobs in turn, back to back");
    foreach (mixed_sizes[i]) begin
      for (int r = 0; r < 3; r++) begin
        add(make_rep_job(mixed_sizes[i], r, KIND_GOOD, 1 + r % 2));
        add(make_duo_job(mixed_sizes[i], r, KIND_GOOD, 2 - r % 2));
      end
    end
    drain("binary and duo-binary in turn");

    $display("phase: binary and duo-binary jobs in turn, coded-stream stall 40%%");
    cod_stall_percent = 40;
    for (int n = 0; n < 12; n++) begin
      int k;
      k = draw_duo_k(64);
      add(make_rep_job(k, $urandom_range(0, 4), KIND_GOOD, $urandom_range(1, REP_MAX)));
      add(make_duo_job(k, $urandom_range(0, 4), KIND_GOOD, $urandom_range(1, REP_MAX)));
    end
    drain("binary and duo-binary in turn with backpressure");
    cod_stall_percent = 0;

    // The checker fails such a job first; the encoder's own check is the backstop
    $display("phase: duo-binary permutation that is not contention-free");
    add(make_duo_job(256, 0, KIND_GOOD));
    add(make_duo_job(256, 0, KIND_COLLIDE));
    add(make_job(384, 1, KIND_GOOD));
    add(make_duo_job(128, 2, KIND_COLLIDE));
    add(make_duo_job(384, 1, KIND_GOOD));
    drain("duo-binary collision");

    $display("phase: random binary and duo-binary jobs with input faults, gaps and backpressure");
    gap_percent = 15;
    cod_stall_percent = 40;
    rep_stall_percent = 30;
    req_stall_percent = 20;
    kind = KIND_GOOD;
    for (int n = 0; n < 40; n++) begin
      kind = draw_kind(kind);
      if ($urandom_range(0, 1) == 1) begin
        add(make_duo_job(draw_duo_k(64), $urandom_range(0, 4), kind, $urandom_range(1, REP_MAX)));
      end else begin
        add(make_rep_job(draw_k(64), $urandom_range(0, 4), kind, $urandom_range(1, REP_MAX)));
      end
    end
    if (kind == KIND_SKIP) add(make_duo_job(128, 0, KIND_GOOD));
    drain("random binary and duo-binary");
    gap_percent = 0;
    cod_stall_percent = 0;
    rep_stall_percent = 0;
    req_stall_percent = 0;

    run_throughput(0, "1/3", 1, CODES_DUO);
    run_throughput(2, "8/9", 1, CODES_DUO);
    run_throughput(2, "8/9", 1, CODES_ALTERNATE);
  endtask

  initial begin
    process stream;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    job_count = 0;
    drops_seen = 0;
    drops_expected = 0;
    cycle = 0;
    gap_percent = 0;
    cod_stall_percent = 0;
    rep_stall_percent = 0;
    req_stall_percent = 0;
    monitors_on = 1'b1;
    sweep_active = 1'b0;
    requests_since_reset = 0;
    written_last = 0;
    shared_buffers = 0;
    writing = null;
    epoch = 8'h3C;
    input_timeout = 24'(TIMEOUT_CYCLES);
    job_valid = 1'b0;
    job = '0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tlast = 1'b0;
    s_tuser = '0;
    if ($value$plusargs("trace=%s", trace_name)) trace_fd = $fopen(trace_name, "w");
    $display("encoder test, seed %0d", seed);

    // Offer a job from reset on, so that it is there in the first cycle after reset
    add(make_job(128, 0, KIND_GOOD));
    job <= pending[0].job;
    job_valid <= 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        stream = process::self();
        drive_stream();
      end
    join_none
    drain("first cycle after reset");

    run_throughput(0, "1/3", 1);
    run_throughput(2, "8/9", 1);
    run_throughput(0, "1/3", 2);
    run_throughput(0, "1/3", 4);
    run_full_beats();
    run_timeout_sweep();
    run_functional();
    run_rep_sizes();
    run_last_beats();
    run_mixed_rep();
    run_long_backpressure();
    run_random_rep();
    run_reset(stream);
    run_duo();
    run_reset_epoch();

    check(drops_seen == drops_expected, $sformatf(
          "drained packets %0d, expected %0d", drops_seen, drops_expected));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run after a fixed number of cycles; this is the test's verdict, not a wall-clock limit
  localparam int WATCHDOG_CYCLES = 400_000;
  int watchdog_count;
  initial begin
    for (watchdog_count = 0; watchdog_count < WATCHDOG_CYCLES; watchdog_count++) @(posedge clk);
    $display("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $display("0 passed, 1 failed");
    $finish;
  end

  // Report the run length against the watchdog
  final $display("run length: %0d cycles of %0d allowed", watchdog_count, WATCHDOG_CYCLES);

  // Stop at the first failed check on +stop_on_fail, which the mutant run passes
  initial begin
    if ($test$plusargs("stop_on_fail")) begin
      wait (failed != 0);
      $display("stopped at the first failed check");
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

endmodule
