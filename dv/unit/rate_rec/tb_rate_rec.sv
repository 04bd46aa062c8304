// Rate recovery unit testbench

module tb_rate_rec;
  import alf_pkg::*;
  import alf_front_pkg::REP_MAX;
  import alf_model_dpi_pkg::*;

  localparam int TIMEOUT_CYCLES = 400;
  localparam int WATCHDOG = 3000000;
  localparam int NUM_RANDOM = 40;
  localparam int NUM_MIXED = 60;

  typedef enum int {
    KIND_GOOD,
    KIND_SHORT,
    KIND_LONG,
    KIND_CHANGE,
    KIND_STALL,
    KIND_SKIP,
    KIND_SILENT
  } kind_e;

  typedef enum int {
    JUNK_NONE,
    JUNK_UNKNOWN,
    JUNK_CHECK
  } junk_e;

  class tb_job;
    int       index;
    alf_job_t job;
    chandle   model;
    int       tx_len;
    int       rep;
    int       values;
    int       raw           [];
    int       ys            [];
    int       yp1           [];
    int       yp2           [];
    int       clip_count;
    int       nonzero_count;
    kind_e    kind;
    junk_e    junk;
    int       cut;
    int       extra;
    bit       send_rest;
    int       id;
    bit       id_known;
    bit       reported;
    bit       harq;
    int       groups_seen;
  endclass

  logic clk;
  logic rst_n = 1'b0;
  int cycle_count = 0;

  logic job_valid;
  logic job_ready;
  alf_job_t job;
  logic [7:0] epoch;
  logic [23:0] input_timeout;
  logic req_valid;
  logic req_ready;
  alf_in_req_t req;
  logic [LLR_PER_BEAT*LLR_IN_W-1:0] s_tdata;
  logic [LLR_PER_BEAT-1:0] s_tkeep;
  logic s_tlast;
  logic [REQ_USER_W-1:0] s_tuser;
  logic s_tvalid;
  logic s_tready;
  logic grp_valid;
  logic grp_ready;
  alf_grp_t grp;
  logic rep_valid;
  logic rep_ready;
  alf_report_t rep;
  logic drop_event;

  alf_rate_rec #(
      .CFG(ALF_CFG_SHIP)
  ) dut (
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
      .s_tkeep      (s_tkeep),
      .s_tlast      (s_tlast),
      .s_tuser      (s_tuser),
      .s_tvalid     (s_tvalid),
      .s_tready     (s_tready),
      .grp_valid    (grp_valid),
      .grp_ready    (grp_ready),
      .grp          (grp),
      .rep_valid    (rep_valid),
      .rep_ready    (rep_ready),
      .rep          (rep),
      .drop_event   (drop_event)
  );

  tb_job jobs[$];
  tb_job owners[$];
  tb_job failures[$];
  int passed;
  int failed;
  int req_count;
  int drops_seen;
  int drops_expected;
  int gap_percent;
  int grp_stall_percent;
  int req_stall_percent;
  int rep_stall_percent;
  int session_base;
  bit monitors_on;
  bit count_owed;
  int owed_meets;

  // Clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Record one check
  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Compute the check word of a request number independently of the package helper
  function automatic logic [15:0] tb_check_word(logic [7:0] ep, int number);
    logic [7:0] reversed;
    for (int b = 0; b < 8; b++) reversed[b] = number[7-b];
    return {ep, reversed ^ 8'h5A ^ 8'(number >> 8)};
  endfunction

  // Draw a rate entry: the reference ones or random masks with garbage above the period
  function automatic alf_rate_t draw_rate(int choice);
    alf_rate_t rate;
    case (choice)
      0: rate = '{rep_code: 2'd0, data_mask: 16'h007E, parity_mask: 16'h0083, period: 5'd8};
      1: rate = '{rep_code: 2'd0, data_mask: 16'hFEFE, parity_mask: 16'h0005, period: 5'd16};
      2: rate = '{rep_code: 2'd0, data_mask: 16'h0001, parity_mask: 16'h0001, period: 5'd1};
      default: begin
        int period;
        bit only_data;
        period = $urandom_range(1, 16);
        only_data = ($urandom_range(0, 9) == 0);
        rate.data_mask = 16'($urandom);
        rate.parity_mask = 16'($urandom);
        rate.period = 5'(period);
        for (int j = 0; j < period; j++) begin
          int kept;
          kept = only_data ? 1 : $urandom_range(1, 3);
          rate.data_mask[j] = kept[0];
          rate.parity_mask[j] = kept[1];
        end
      end
    endcase
    return rate;
  endfunction

  // Round x*s/16 half up toward plus infinity, written as an explicit floor
  function automatic int floor_div16(int numerator);
    if (numerator >= 0) return numerator / 16;
    return -((-numerator + 15) / 16);
  endfunction

  // Take the model's packet and check its channel values against the testbench's own sums
  function automatic void make_stream(tb_job t);
    int kept[$];
    int j;
    t.values = alf_dpi_kept_len(t.model);
    t.tx_len = alf_dpi_tx_len(t.model);
    check(t.tx_len == t.rep * t.values && alf_dpi_job_rep(t.model) == t.rep, $sformatf(
          "job %0d: model packet of %0d LLRs for %0d values at REP %0d",
          t.index,
          t.tx_len,
          t.values,
          t.rep
          ));
    t.raw = new[t.tx_len];
    for (int n = 0; n < t.tx_len; n++) t.raw[n] = alf_dpi_tx_llr(t.model, n);

    // Combine, scale and clip each value
    t.clip_count = 0;
    t.nonzero_count = 0;
    for (int v = 0; v < t.values; v++) begin
      int x;
      int y;
      x = 0;
      for (int c = 0; c < t.rep; c++) x += t.raw[t.rep*v+c];
      y = floor_div16(x * int'(t.job.llr_scale) + 8);
      if (y > 31 || y < -31) begin
        if (t.clip_count < 65535) t.clip_count++;
      end
      if (y > 31) y = 31;
      if (y < -31) y = -31;
      if (y != 0 && t.nonzero_count < 65535) t.nonzero_count++;
      kept.push_back(y);
    end

    // Place the values in transmission order, zero where punctured
    t.ys = new[int'(t.job.k)];
    t.yp1 = new[int'(t.job.k)];
    t.yp2 = new[int'(t.job.k)];
    j = 0;
    for (int i = 0; i < int'(t.job.k); i++) begin
      int ph;
      ph = i % int'(t.job.rate.period);
      t.ys[i] = 0;
      t.yp1[i] = 0;
      t.yp2[i] = 0;
      if (t.job.rate.data_mask[ph]) t.ys[i] = kept[j++];
      if (t.job.rate.parity_mask[ph]) begin
        t.yp1[i] = kept[j++];
        t.yp2[i] = kept[j++];
      end
    end
    check(j == t.values, $sformatf("job %0d: %0d values placed of %0d", t.index, j, t.values));

    // Take the model's values, which must agree with the testbench's own
    begin
      int errors;
      errors = 0;
      for (int i = 0; i < int'(t.job.k); i++) begin
        int model_ys;
        int model_yp1;
        int model_yp2;
        model_ys  = alf_dpi_ys(t.model, i);
        model_yp1 = alf_dpi_yp1(t.model, i);
        model_yp2 = alf_dpi_yp2(t.model, i);
        if (t.ys[i] != model_ys || t.yp1[i] != model_yp1 || t.yp2[i] != model_yp2) errors++;
        t.ys[i]  = model_ys;
        t.yp1[i] = model_yp1;
        t.yp2[i] = model_yp2;
      end
      errors += (t.clip_count != alf_dpi_clip_count(t.model));
      errors += (t.nonzero_count != alf_dpi_nonzero_count(t.model));
      check(errors == 0, $sformatf(
            "job %0d: testbench values agree with the model at REP %0d", t.index, t.rep));
      t.clip_count = alf_dpi_clip_count(t.model);
      t.nonzero_count = alf_dpi_nonzero_count(t.model);
    end
  endfunction

  // Build one job and its reference channel values
  function automatic tb_job make_job(int index, kind_e kind, int max_k, int rate_choice = -1,
                                     int rep = 1, int fixed_k = 0, int scale = -1);
    tb_job t;
    int k;
    int mode;
    t = new();
    t.index = index;
    t.kind = kind;
    t.junk = JUNK_NONE;
    t.rep = rep;
    if (fixed_k > 0) k = fixed_k;
    else do k = 128 * $urandom_range(1, max_k / 128); while (k % 7 == 0);
    t.job = '0;
    t.job.qid = 2'($urandom);
    t.job.rob_idx = 4'(index);
    t.job.desc_index = 16'(index);
    t.job.tag = $urandom;
    t.job.engine = 2'($urandom);
    t.job.k = K_W'(k);
    t.job.max_iter = 5'd1;
    t.job.llr_scale = 8'($urandom);
    if ($urandom_range(0, 4) == 0) t.job.llr_scale = 8'd16;
    if (scale >= 0) t.job.llr_scale = 8'(scale);
    t.job.rate = draw_rate((rate_choice < 0) ? $urandom_range(0, 5) : rate_choice);
    t.job.rate.rep_code = 2'(rep - 1);
    t.job.p = 13'd9;
    t.job.s = {13'd5, 13'd27, 13'd13, 13'd3};
    t.job.ext_scale = 4'd6;

    // A job with a HARQ flag carries its input failure in the end mark instead of a report
    t.harq = ($urandom_range(0, 3) == 0);
    if (t.harq) begin
      t.job.harq_combine = 1'($urandom);
      t.job.harq_store   = !t.job.harq_combine || 1'($urandom);
    end
    t.model = alf_dpi_job_new(
        k,
        32,
        9,
        3,
        13,
        27,
        5,
        int'(t.job.rate.data_mask),
        int'(t.job.rate.parity_mask),
        int'(t.job.rate.period),
        6,
        0,
        0,
        1,
        0,
        int'(t.job.llr_scale)
    );
    alf_dpi_job_set_rep(t.model, rep);
    t.tx_len = alf_dpi_tx_len(t.model);
    mode = $urandom_range(0, 6);
    alf_dpi_make_block(t.model, int'($urandom), 200 + int'($urandom_range(0, 600)),
                       (mode > 5) ? 0 : mode);
    if (mode == 6) begin
      for (int j = 0; j < t.tx_len; j++) begin
        case ($urandom_range(
            0, 7
        ))
          0: alf_dpi_set_tx_llr(t.model, j, -128);
          1: alf_dpi_set_tx_llr(t.model, j, 127);
          2: alf_dpi_set_tx_llr(t.model, j, 0);
          3: alf_dpi_set_tx_llr(t.model, j, int'($urandom_range(0, 255)) - 128);
          default: ;
        endcase
      end
    end
    void'(alf_dpi_run(t.model));
    make_stream(t);
    t.cut = 64 * $urandom_range(1, (t.tx_len - 1) / 64);
    if (kind == KIND_SHORT) begin
      // End a repeated packet inside a run
      do t.cut = $urandom_range(1, t.tx_len - 1); while (t.rep > 1 && t.cut % t.rep == 0);
    end
    t.extra = $urandom_range(1, 130);
    t.send_rest = $urandom_range(0, 1);
    return t;
  endfunction

  // Queue a job with its expected outcome
  function automatic void add_job(tb_job t);
    jobs.push_back(t);
    owners.push_back(t);
    if (t.kind != KIND_GOOD && !t.harq) failures.push_back(t);
    if (t.junk != JUNK_NONE) drops_expected++;
    if (t.kind == KIND_STALL && t.send_rest) drops_expected++;
  endfunction

  function automatic logic [7:0] expected_status(tb_job t);
    case (t.kind)
      KIND_SHORT, KIND_CHANGE: return ST_INPUT_SHORT;
      KIND_LONG: return ST_INPUT_LONG;
      KIND_SKIP: return ST_INPUT_LABEL;
      default: return ST_INPUT_TIMEOUT;
    endcase
  endfunction

  // Request channel
  always @(posedge clk) begin
    if (rst_n && monitors_on && req_valid && req_ready) begin
      if (req_count - session_base < jobs.size()) begin
        tb_job t;
        t = jobs[req_count-session_base];
        check(req.id == 8'(req_count - session_base) && req.check == tb_check_word(
              epoch, req_count - session_base) && req.qid == t.job.qid && req.tag == t.job.tag,
              $sformatf(
              "request %0d: id %0d check %04x queue %0d tag %08x, expected queue %0d tag %08x",
              t.index,
              req.id,
              req.check,
              req.qid,
              req.tag,
              t.job.qid,
              t.job.tag
              ));
        t.id = req_count - session_base;
        t.id_known = 1'b1;
      end else check(1'b0, "request without a job");
      req_count++;
    end
    req_ready <= ($urandom_range(0, 99) >= req_stall_percent);
  end

  // Reports
  always @(posedge clk) begin
    if (rst_n && monitors_on && rep_valid && rep_ready) begin
      if (failures.size() == 0) check(1'b0, $sformatf("unexpected report status %0d", rep.status));
      else begin
        tb_job t;
        t = failures.pop_front();
        check(
            rep.qid == t.job.qid && rep.rob_idx == t.job.rob_idx && rep.engine == t.job.engine &&
              rep.engine_valid && rep.status == expected_status(
            t) && rep.iterations == '0 && rep.clip_count == '0 && rep.nonzero_count == '0,
            $sformatf(
            "report of job %0d: status %0d, expected %0d", t.index, rep.status, expected_status(t)
            ));
        t.reported = 1'b1;
        $display("job %0d: report status %0d", t.index, rep.status);
      end
    end
    rep_ready <= ($urandom_range(0, 99) >= rep_stall_percent);
  end

  // Groups and end marks
  always @(posedge clk) begin
    if (rst_n && monitors_on && grp_valid && grp_ready) begin
      if (owners.size() == 0) check(1'b0, "unexpected group");
      else begin
        tb_job t;
        t = owners[0];
        if (grp.job.tag != t.job.tag || grp.job.rob_idx != t.job.rob_idx) begin
          check(1'b0, $sformatf("group of job %0d carries tag %08x", t.index, grp.job.tag));
        end
        if (!grp.end_mark) begin
          if (t.kind == KIND_GOOD) begin
            int errors;
            errors = 0;
            for (int j = 0; j < POS_PER_GROUP; j++) begin
              int i;
              logic [POS_W-1:0] expect_pos;
              i = 64 * t.groups_seen + j;
              expect_pos = {6'(t.yp2[i]), 6'(t.yp1[i]), 6'(t.ys[i])};
              if (grp.pos[j] !== expect_pos) begin
                if (errors < 4) begin
                  $display("  job %0d position %0d: got %05x expected %05x", t.index, i,
                           grp.pos[j], expect_pos);
                end
                errors++;
              end
            end
            check(errors == 0, $sformatf("job %0d group %0d values", t.index, t.groups_seen));
          end
          t.groups_seen++;
          check(t.groups_seen <= int'(t.job.k) / 64, $sformatf("job %0d group count", t.index));
        end else begin
          void'(owners.pop_front());
          if (t.kind == KIND_GOOD) begin
            check(
                !grp.fail && grp.status == '0 && t.groups_seen == int'(t.job.k) / 64 &&
                  int'(grp.job.clip_count) == t.clip_count &&
                  int'(grp.job.nonzero_count) == t.nonzero_count,
                $sformatf(
                "job %0d end: fail %0d groups %0d counts %0d/%0d expected %0d/%0d",
                t.index,
                grp.fail,
                t.groups_seen,
                grp.job.clip_count,
                grp.job.nonzero_count,
                t.clip_count,
                t.nonzero_count
                ));
            $display("job %0d: K %0d period %0d REP %0d scale %0d, %0d groups and counts match",
                     t.index, t.job.k, t.job.rate.period, t.rep, t.job.llr_scale, t.groups_seen);
          end else begin
            check(grp.fail && grp.status == expected_status(t), $sformatf(
                  "job %0d end mark: fail %0d status %0d, expected status %0d",
                  t.index,
                  grp.fail,
                  grp.status,
                  expected_status(
                      t
                  )
                  ));
            if (t.harq) t.reported = 1'b1;
            if (t.kind == KIND_SKIP || t.kind == KIND_SILENT) begin
              check(t.groups_seen == 0, $sformatf(
                    "job %0d failed before its packet but sent %0d groups", t.index, t.groups_seen
                    ));
            end
          end
        end
      end
    end
    if (rst_n && monitors_on && drop_event) drops_seen++;
    grp_ready <= ($urandom_range(0, 99) >= grp_stall_percent);
  end

  // Count cycles that classify an owed ready cycle without a beat while owing a new one
  always @(posedge clk) begin
    if (rst_n && count_owed && dut.u_match.idle_event && s_tready && !s_tvalid) owed_meets++;
  end

  // No valid or ready output during reset; the first edge applies the reset to random state
  always @(posedge clk) begin
    cycle_count++;
    if (!rst_n && cycle_count > 1) begin
      check(!job_ready && !req_valid && !s_tready && !grp_valid && !rep_valid,
            "an output is high during reset");
    end
  end

  // Send one beat with random gaps ahead of it
  task automatic send_beat(logic [LLR_PER_BEAT*LLR_IN_W-1:0] data, logic [LLR_PER_BEAT-1:0] keep,
                           bit last, logic [REQ_USER_W-1:0] user);
    while ($urandom_range(
        0, 99
    ) < gap_percent) begin
      s_tvalid <= 1'b0;
      @(posedge clk);
    end
    s_tvalid <= 1'b1;
    s_tdata  <= data;
    s_tkeep  <= keep;
    s_tlast  <= last;
    s_tuser  <= user;
    @(posedge clk);
    while (!s_tready) @(posedge clk);
  endtask

  // Stop offering beats; the last call of send_beat leaves TVALID high
  task automatic stream_idle();
    s_tvalid <= 1'b0;
    s_tuser  <= REQ_USER_W'($urandom);
  endtask

  // Keep pattern with n ones, contiguous or scattered
  function automatic logic [LLR_PER_BEAT-1:0] keep_of(int n);
    logic [LLR_PER_BEAT-1:0] keep;
    keep = '0;
    if ($urandom_range(0, 1) == 0) begin
      for (int i = 0; i < n; i++) keep[i] = 1'b1;
    end else begin
      int placed;
      placed = 0;
      while (placed < n) begin
        int b;
        b = $urandom_range(0, LLR_PER_BEAT - 1);
        if (!keep[b]) begin
          keep[b] = 1'b1;
          placed++;
        end
      end
    end
    return keep;
  endfunction

  // Send LLRs first..first+count-1 of a job; beats before the last are full
  task automatic send_llrs(tb_job t, int first, int count, bit with_last,
                           logic [REQ_USER_W-1:0] user);
    for (int b = first; b < first + count; b += LLR_PER_BEAT) begin
      logic [LLR_PER_BEAT*LLR_IN_W-1:0] data;
      int n;
      bit last;
      n = (first + count - b < LLR_PER_BEAT) ? first + count - b : LLR_PER_BEAT;
      last = with_last && (b + LLR_PER_BEAT >= first + count);
      for (int i = 0; i < LLR_PER_BEAT; i++) begin
        if (i < n && b + i < t.tx_len) data[8*i+:8] = 8'(t.raw[b+i]);
        else data[8*i+:8] = 8'($urandom);
      end
      send_beat(data, last ? keep_of(n) : 64'($urandom) << $urandom_range(0, 8), last, user);
    end
  endtask

  // Send a drained packet of one to three beats
  task automatic send_junk(logic [REQ_USER_W-1:0] user);
    int beats;
    beats = $urandom_range(1, 3);
    for (int b = 0; b < beats; b++) begin
      send_beat({16{$urandom}}, keep_of($urandom_range(0, 64)), b == beats - 1, user);
    end
  endtask

  function automatic logic [REQ_USER_W-1:0] user_of_number(int number);
    return {tb_check_word(epoch, number), 8'(number)};
  endfunction

  function automatic logic [REQ_USER_W-1:0] user_of(tb_job t);
    return user_of_number(t.id);
  endfunction

  // Drive the stream in job order, up to job last (all jobs when negative)
  task automatic drive_stream(int from, int last = -1);
    for (int n = from; n < ((last < 0) ? jobs.size() : last + 1); n++) begin
      tb_job t;
      t = jobs[n];
      if (!t.id_known) stream_idle();
      while (!t.id_known) @(posedge clk);
      if (t.junk == JUNK_UNKNOWN) send_junk({REQ_CHECK_W'($urandom), 8'(t.id + 100)});
      if (t.junk == JUNK_CHECK) send_junk(user_of(t) ^ REQ_USER_W'('h100));
      case (t.kind)
        KIND_GOOD: send_llrs(t, 0, t.tx_len, 1'b1, user_of(t));
        KIND_SHORT: send_llrs(t, 0, t.cut, 1'b1, user_of(t));
        KIND_LONG: send_llrs(t, 0, t.tx_len + t.extra, 1'b1, user_of(t));
        KIND_CHANGE: send_llrs(t, 0, t.cut, 1'b0, user_of(t));
        KIND_STALL: begin
          send_llrs(t, 0, t.cut, 1'b0, user_of(t));
          stream_idle();
          while (!t.reported) @(posedge clk);
          if (t.send_rest) send_llrs(t, t.cut, t.tx_len - t.cut, 1'b1, user_of(t));
        end
        KIND_SILENT: begin
          stream_idle();
          while (!t.reported) @(posedge clk);
        end
        default: ;
      endcase
    end
    stream_idle();
  endtask

  // Offer jobs in order
  task automatic drive_jobs(int from);
    for (int n = from; n < jobs.size(); n++) begin
      while ($urandom_range(
          0, 3
      ) == 0) begin
        job_valid <= 1'b0;
        @(posedge clk);
      end
      job_valid <= 1'b1;
      job <= jobs[n].job;
      @(posedge clk);
      while (!job_ready) @(posedge clk);
    end
    job_valid <= 1'b0;
  endtask

  // Wait until every expected item has arrived
  task automatic drain(string phase);
    int cycles;
    cycles = 0;
    while ((owners.size() != 0 || failures.size() != 0) && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    check(cycles < WATCHDOG, $sformatf(
          "%s finished (%0d owners, %0d reports left)", phase, owners.size(), failures.size()));
    repeat (20) @(posedge clk);
    $display("%s: %0d packets drained, %0d expected", phase, drops_seen, drops_expected);
  endtask

  // Choose a kind that keeps the expected outcome well defined
  function automatic kind_e draw_kind(kind_e previous);
    int r;
    if (previous == KIND_SKIP || previous == KIND_CHANGE) begin
      r = $urandom_range(0, 5);
      return (r == 0) ? KIND_SHORT : (r == 1) ? KIND_LONG : KIND_GOOD;
    end
    r = $urandom_range(0, 13);
    case (r)
      0: return KIND_SHORT;
      1: return KIND_LONG;
      2: return KIND_CHANGE;
      3: return KIND_STALL;
      4: return KIND_SKIP;
      5: return KIND_SILENT;
      default: return KIND_GOOD;
    endcase
  endfunction

  task automatic run_phase(string phase, int count, int max_k, bit protocol, int rep = 1);
    int from;
    kind_e previous;
    from = jobs.size();
    previous = KIND_GOOD;
    for (int n = 0; n < count; n++) begin
      tb_job t;
      kind_e kind;
      kind = protocol ? draw_kind(previous) : KIND_GOOD;
      if (n == count - 1) kind = KIND_GOOD;
      t = make_job(jobs.size(), kind, max_k, -1, (rep > 0) ? rep : $urandom_range(1, REP_MAX));
      if (protocol && $urandom_range(0, 7) == 0 && previous != KIND_CHANGE) begin
        t.junk = ($urandom_range(0, 1) == 0) ? JUNK_UNKNOWN : JUNK_CHECK;
      end
      add_job(t);
      previous = kind;
    end
    $display("%s: %0d jobs", phase, count);
    fork
      drive_jobs(from);
      drive_stream(from);
    join
    drain(phase);
  endtask

  // Directed protocol cases, each followed by a good job
  task automatic run_directed();
    kind_e kinds[7] = '{
        KIND_SHORT,
        KIND_LONG,
        KIND_CHANGE,
        KIND_STALL,
        KIND_SKIP,
        KIND_SILENT,
        KIND_GOOD
    };
    int from;
    from = jobs.size();
    foreach (kinds[n]) begin
      tb_job t;
      t = make_job(jobs.size(), kinds[n], 1024);
      if (kinds[n] == KIND_STALL) t.send_rest = 1'b1;
      add_job(t);
      t = make_job(jobs.size(), KIND_GOOD, 1024);
      if (n == 5) t.junk = JUNK_UNKNOWN;
      if (n == 6) t.junk = JUNK_CHECK;
      add_job(t);
    end
    $display("directed protocol cases: %0d jobs", jobs.size() - from);
    fork
      drive_jobs(from);
      drive_stream(from);
    join
    drain("directed protocol cases");
  endtask

  // Protocol cases at one REP, each followed by a good job of the next REP. The failing packets
  // end inside a run where the REP allows it, and the good jobs at the 8/9 entry leave a last beat
  // of fewer than 64 values unless K is a multiple of 512.
  task automatic run_rep_directed(int rep);
    kind_e kinds[7] = '{
        KIND_SHORT,
        KIND_LONG,
        KIND_CHANGE,
        KIND_STALL,
        KIND_SKIP,
        KIND_SILENT,
        KIND_GOOD
    };
    int from;
    int next_rep;
    from = jobs.size();
    next_rep = rep % REP_MAX + 1;
    foreach (kinds[n]) begin
      tb_job t;
      t = make_job(jobs.size(), kinds[n], 2048, -1, rep);
      if (kinds[n] == KIND_STALL) begin
        t.send_rest = 1'b1;
        if (rep == 3) t.cut = 64 * (1 + 3 * $urandom_range(0, (t.tx_len - 65) / 192));
      end
      if (kinds[n] == KIND_GOOD) begin
        add_job(make_job(jobs.size(), KIND_GOOD, 2048, 1, rep, 128 * (2 * $urandom_range(0, 7) + 1)
                ));
      end
      add_job(t);
      t = make_job(jobs.size(), KIND_GOOD, 2048, 1, next_rep);
      if (n == 5) t.junk = JUNK_UNKNOWN;
      if (n == 6) t.junk = JUNK_CHECK;
      add_job(t);
    end
    $display("repetition cases at REP %0d: %0d jobs, good jobs at REP %0d between them", rep,
             jobs.size() - from, next_rep);
    fork
      drive_jobs(from);
      drive_stream(from);
    join
    drain($sformatf("repetition cases at REP %0d", rep));
  endtask

  // The longest packet: K = 8,192 on the 1/3 entry at REP = 4, 1,536 beats, then a short job
  task automatic run_longest();
    tb_job t;
    int from;
    from = jobs.size();
    t = make_job(jobs.size(), KIND_GOOD, 8192, 2, REP_MAX, 8192, $urandom_range(4, 24));
    check(t.tx_len == 98304, $sformatf("longest packet carries %0d LLRs", t.tx_len));
    add_job(t);
    add_job(make_job(jobs.size(), KIND_GOOD, 1024, -1, 1));
    t = make_job(jobs.size(), KIND_GOOD, 8192, 2, 3, 8192, $urandom_range(4, 24));
    add_job(t);
    $display("longest packet: %0d beats at REP %0d, then REP 1 and a 1,152-beat packet at REP 3",
             (98304 + 63) / 64, REP_MAX);
    fork
      drive_jobs(from);
      drive_stream(from);
    join
    drain("longest packet");
  endtask

  // Sweep the first-beat delay around INPUT_TIMEOUT
  task automatic run_timeout_sweep();
    int limits[3] = '{1, 2, 4};
    int saved_gap;
    int saved_grp;
    int saved_req;
    saved_gap = gap_percent;
    saved_grp = grp_stall_percent;
    saved_req = req_stall_percent;
    gap_percent = 0;
    grp_stall_percent = 0;
    req_stall_percent = 0;
    repeat (4) @(posedge clk);
    foreach (limits[n]) begin
      int limit;
      limit = limits[n];
      input_timeout = 24'(limit);
      for (int delay = (limit > 1) ? limit - 1 : 1; delay <= limit + 2; delay++) begin
        tb_job t;
        int from;
        from = jobs.size();
        t = make_job(jobs.size(), (delay > limit) ? KIND_SILENT : KIND_GOOD, 256);
        add_job(t);
        if (delay > limit) drops_expected++;
        $display("timeout sweep: INPUT_TIMEOUT %0d, first beat %0d cycles after the request",
                 limit, delay);
        fork
          drive_jobs(from);
          begin
            logic [REQ_USER_W-1:0] user;

            // Hold the first beat back from the request's handshake
            do @(posedge clk); while (!(req_valid && req_ready));
            user = user_of_number(t.index);
            repeat (delay - 1) @(posedge clk);
            send_llrs(t, 0, t.tx_len, 1'b1, user);
            stream_idle();
          end
        join
        drain("timeout sweep");
      end
    end
    input_timeout = 24'(TIMEOUT_CYCLES);
    gap_percent = saved_gap;
    grp_stall_percent = saved_grp;
    req_stall_percent = saved_req;
  endtask

  // Time out while the loader holds the groups back, and on a drained beat
  task automatic run_timeout_corners();
    tb_job good;
    tb_job silent;
    tb_job drained;
    int from;
    int saved_gap;
    int saved_grp;
    int saved_req;
    saved_gap = gap_percent;
    saved_grp = grp_stall_percent;
    saved_req = req_stall_percent;
    gap_percent = 0;
    grp_stall_percent = 0;
    req_stall_percent = 0;
    input_timeout = 24'(10);

    // Hold the groups back from the good job's last beat on, so the silent job's limit falls
    // into cycles in which no item can leave
    $display("timeout corners: limit reached while the group output is held");
    from = jobs.size();
    good = make_job(jobs.size(), KIND_GOOD, 1024);
    add_job(good);
    silent = make_job(jobs.size(), KIND_SILENT, 256);
    add_job(silent);
    fork
      drive_jobs(from);
      begin
        while (!good.id_known) @(posedge clk);
        send_llrs(good, 0, good.tx_len, 1'b1, user_of(good));
        stream_idle();
        grp_stall_percent = 100;
        repeat (80) @(posedge clk);
        grp_stall_percent = 0;
      end
    join
    drain("timeout with the group output held");

    // Fill every counted cycle up to the limit with a drained packet
    $display("timeout corners: limit reached on a drained beat");
    input_timeout = 24'(4);
    from = jobs.size();
    drained = make_job(jobs.size(), KIND_SILENT, 256);
    add_job(drained);
    drops_expected++;
    fork
      drive_jobs(from);
      begin
        logic [7:0] other;
        do @(posedge clk); while (!(req_valid && req_ready));
        other = req.id + 8'd100;
        for (int b = 0; b < 4; b++) begin
          send_beat({16{$urandom}}, '1, b == 3, user_of_number(int'(other)));
        end
        stream_idle();
      end
    join
    drain("timeout on a drained beat");

    input_timeout = 24'(TIMEOUT_CYCLES);
    gap_percent = saved_gap;
    grp_stall_percent = saved_grp;
    req_stall_percent = saved_req;
  endtask

  // Offer nothing for a number of cycles with s_tready high
  task automatic wait_ready(int count);
    int seen;
    stream_idle();
    seen = 0;
    while (seen < count) begin
      @(posedge clk);
      if (s_tready) seen++;
    end
  endtask

  // Send beat b of a job, with TLAST on the job's last beat
  task automatic send_beat_of(tb_job t, int b, logic [REQ_USER_W-1:0] user);
    int first;
    first = LLR_PER_BEAT * b;
    if (first + LLR_PER_BEAT >= t.tx_len) send_llrs(t, first, t.tx_len - first, 1'b1, user);
    else send_llrs(t, first, LLR_PER_BEAT, 1'b0, user);
  endtask

  // Space the beats of a packet by INPUT_TIMEOUT - 1 counted cycles, or once by INPUT_TIMEOUT,
  // while the group output is held, so that owed and new ready cycles without a beat meet
  task automatic run_timeout_held();
    int limits[4] = '{1, 2, 3, 7};
    int saved_gap;
    int saved_grp;
    int saved_req;
    saved_gap = gap_percent;
    saved_grp = grp_stall_percent;
    saved_req = req_stall_percent;
    gap_percent = 0;
    req_stall_percent = 0;
    grp_stall_percent = 70;
    owed_meets = 0;
    count_owed = 1'b1;
    foreach (limits[n]) begin
      for (int late = 0; late < 2; late++) begin
        tb_job t;
        int from;
        int beats;
        int stop;
        input_timeout = 24'(limits[n]);
        from = jobs.size();
        t = make_job(jobs.size(), late ? KIND_STALL : KIND_GOOD, 2048);
        beats = (t.tx_len + LLR_PER_BEAT - 1) / LLR_PER_BEAT;
        stop = late ? $urandom_range(1, beats - 1) : beats;
        t.send_rest = late;
        add_job(t);
        $display("timeout with held output: INPUT_TIMEOUT %0d, %0d beats, %s", limits[n], beats,
                 late ? $sformatf("beat %0d after %0d counted cycles", stop, limits[n])
                 : "every beat in the last counted cycle");
        fork
          drive_jobs(from);
          begin
            do @(posedge clk); while (!(req_valid && req_ready));
            send_beat_of(t, 0, user_of_number(t.index));
            for (int b = 1; b < beats; b++) begin
              wait_ready((b == stop) ? limits[n] : limits[n] - 1);
              send_beat_of(t, b, user_of_number(t.index));
            end
            stream_idle();
          end
        join
        drain("timeout with held output");
      end
    end
    count_owed = 1'b0;
    $display("timeout with held output: an owed and a new idle cycle met in %0d cycles",
             owed_meets);
    check(owed_meets > 0, "an owed and a new ready cycle without a beat meet");
    input_timeout = 24'(TIMEOUT_CYCLES);
    gap_percent = saved_gap;
    grp_stall_percent = saved_grp;
    req_stall_percent = saved_req;
  endtask

  // A beat in the last counted cycle that cuts the packet or answers the next request decides
  // the status, and the same beat one counted cycle later meets a job that has timed out
  task automatic run_last_cycle();
    int limit;
    int saved_gap;
    int saved_grp;
    int saved_req;
    saved_gap = gap_percent;
    saved_grp = grp_stall_percent;
    saved_req = req_stall_percent;
    gap_percent = 0;
    grp_stall_percent = 0;
    req_stall_percent = 0;
    limit = 60;
    input_timeout = 24'(limit);
    for (int cut = 0; cut < 2; cut++) begin
      for (int late = 0; late < 2; late++) begin
        tb_job lead;
        tb_job head;
        tb_job next;
        kind_e kind;
        int from;
        from = jobs.size();
        if (late) kind = cut ? KIND_STALL : KIND_SILENT;
        else kind = cut ? KIND_CHANGE : KIND_SKIP;
        lead = make_job(jobs.size(), KIND_GOOD, 256);
        add_job(lead);
        head = make_job(jobs.size(), kind, 1024);
        head.send_rest = 1'b0;
        add_job(head);
        next = make_job(jobs.size(), KIND_GOOD, 1024);
        add_job(next);
        $display("last counted cycle: next job's first beat after %0d counted cycles %s",
                 late ? limit : limit - 1, cut ? "inside a packet" : "before the packet");
        fork
          drive_jobs(from);
          begin
            while (!next.id_known) @(posedge clk);
            send_llrs(lead, 0, lead.tx_len, 1'b1, user_of(lead));
            if (cut) send_llrs(head, 0, head.cut, 1'b0, user_of(head));
            wait_ready(late ? limit : limit - 1);
            send_llrs(next, 0, next.tx_len, 1'b1, user_of(next));
            stream_idle();
          end
        join
        drain("last counted cycle");
      end
    end
    input_timeout = 24'(TIMEOUT_CYCLES);
    gap_percent = saved_gap;
    grp_stall_percent = saved_grp;
    req_stall_percent = saved_req;
  endtask

  // INPUT_TIMEOUT written while a request is timed: the value in force in a counted cycle
  // decides it, and the request keeps the cycles it has counted
  typedef struct {
    int old_limit;
    int write_at;
    int new_limit;
    int delay;
    bit good;
  } timeout_write_t;

  task automatic run_timeout_write();
    timeout_write_t cases[9] = '{
        '{20, 20, 40, 21, 1'b1},
        '{20, 21, 40, 21, 1'b0},
        '{20, 20, 40, 40, 1'b1},
        '{20, 20, 40, 41, 1'b0},
        '{40, 30, 10, 30, 1'b1},
        '{40, 30, 10, 31, 1'b0},
        '{40, 10, 25, 25, 1'b1},
        '{40, 10, 25, 26, 1'b0},
        '{40, 39, 1, 40, 1'b0}
    };
    int saved_gap;
    int saved_grp;
    int saved_req;
    saved_gap = gap_percent;
    saved_grp = grp_stall_percent;
    saved_req = req_stall_percent;
    gap_percent = 0;
    grp_stall_percent = 0;
    req_stall_percent = 0;
    repeat (4) @(posedge clk);
    foreach (cases[n]) begin
      tb_job t;
      int from;
      input_timeout = 24'(cases[n].old_limit);
      from = jobs.size();
      t = make_job(jobs.size(), cases[n].good ? KIND_GOOD : KIND_SILENT, 256);
      add_job(t);
      if (!cases[n].good) drops_expected++;
      $display("timeout write: INPUT_TIMEOUT %0d, %0d from cycle %0d, first beat in cycle %0d, %s",
               cases[n].old_limit, cases[n].new_limit, cases[n].write_at, cases[n].delay,
               cases[n].good ? "good" : "INPUT_TIMEOUT");
      fork
        drive_jobs(from);
        begin
          logic [REQ_USER_W-1:0] user;

          // Place the write and the first beat by cycles after the request's handshake
          do @(posedge clk); while (!(req_valid && req_ready));
          user = user_of_number(t.index);
          fork
            begin
              repeat (cases[n].write_at - 1) @(posedge clk);
              input_timeout <= 24'(cases[n].new_limit);
            end
            begin
              repeat (cases[n].delay - 1) @(posedge clk);
              send_llrs(t, 0, t.tx_len, 1'b1, user);
              stream_idle();
            end
          join
        end
      join
      drain("timeout write");
    end
    input_timeout = 24'(TIMEOUT_CYCLES);
    gap_percent = saved_gap;
    grp_stall_percent = saved_grp;
    req_stall_percent = saved_req;
  endtask

  // Send a packet that fails with INPUT_LONG and carries rest full beats after that beat
  task automatic send_long(tb_job t, int rest);
    int long_beat;
    long_beat = t.tx_len / LLR_PER_BEAT;
    send_llrs(t, 0, (long_beat + 1 + rest) * LLR_PER_BEAT, 1'b1, user_of(t));
  endtask

  // The rest of a packet after INPUT_LONG is drained without a count in DROP_COUNT, also while
  // the next request times out on its beats, and a drained packet counts once whatever its length
  task automatic run_long_rest();
    tb_job long_job;
    tb_job next;
    tb_job silent;
    int from;
    int drops_before;
    int saved_gap;
    int saved_grp;
    int saved_req;
    saved_gap = gap_percent;
    saved_grp = grp_stall_percent;
    saved_req = req_stall_percent;
    gap_percent = 0;
    grp_stall_percent = 0;
    req_stall_percent = 0;

    $display("rest after INPUT_LONG: six beats, then the next job");
    drops_before = drops_seen;
    from = jobs.size();
    long_job = make_job(jobs.size(), KIND_LONG, 1024);
    add_job(long_job);
    next = make_job(jobs.size(), KIND_GOOD, 1024);
    add_job(next);
    fork
      drive_jobs(from);
      begin
        while (!next.id_known) @(posedge clk);
        send_long(long_job, 6);
        send_llrs(next, 0, next.tx_len, 1'b1, user_of(next));
        stream_idle();
      end
    join
    drain("rest after INPUT_LONG");
    check(drops_seen == drops_before, $sformatf(
          "rest after INPUT_LONG: %0d drained packets counted, expected none",
          drops_seen - drops_before
          ));

    // At INPUT_TIMEOUT = 6 the next request fails on the sixth beat of an eight-beat rest, which
    // is drained on, and the job after it counts the last two beats
    $display("rest after INPUT_LONG: eight beats, the next request times out on the sixth");
    input_timeout = 24'(6);
    drops_before = drops_seen;
    from = jobs.size();
    long_job = make_job(jobs.size(), KIND_LONG, 1024);
    add_job(long_job);
    silent = make_job(jobs.size(), KIND_SILENT, 1024);
    add_job(silent);
    next = make_job(jobs.size(), KIND_GOOD, 1024);
    add_job(next);
    fork
      drive_jobs(from);
      begin
        while (!next.id_known) @(posedge clk);
        send_long(long_job, 8);
        send_llrs(next, 0, next.tx_len, 1'b1, user_of(next));
        stream_idle();
      end
    join
    drain("rest after INPUT_LONG with a timeout");
    check(drops_seen == drops_before, $sformatf(
          "rest after INPUT_LONG with a timeout: %0d drained packets counted, expected none",
          drops_seen - drops_before
          ));
    input_timeout = 24'(TIMEOUT_CYCLES);

    // A packet of an unknown ID counts once for all its beats
    $display("rest after INPUT_LONG: a five-beat packet of an unknown ID");
    drops_before = drops_seen;
    from = jobs.size();
    next = make_job(jobs.size(), KIND_GOOD, 1024);
    add_job(next);
    drops_expected++;
    fork
      drive_jobs(from);
      begin
        logic [REQ_USER_W-1:0] unknown;
        while (!next.id_known) @(posedge clk);
        unknown = {REQ_CHECK_W'($urandom), 8'(next.id + 100)};
        for (int b = 0; b < 5; b++) send_beat({16{$urandom}}, '1, b == 4, unknown);
        send_llrs(next, 0, next.tx_len, 1'b1, user_of(next));
        stream_idle();
      end
    join
    drain("five-beat drained packet");
    check(drops_seen == drops_before + 1, $sformatf(
          "five-beat drained packet: %0d drained packets counted, expected 1",
          drops_seen - drops_before
          ));
    gap_percent = saved_gap;
    grp_stall_percent = saved_grp;
    req_stall_percent = saved_req;
  endtask

  // Every LLR without TLAST, then a TUSER change or a TLAST beat without a TKEEP bit
  task automatic run_end_without_last();
    for (int empty_last = 0; empty_last < 2; empty_last++) begin
      tb_job t;
      tb_job next;
      int from;
      from = jobs.size();
      t = make_job(jobs.size(), KIND_CHANGE, 2048, 2);
      check(t.tx_len % LLR_PER_BEAT == 0, $sformatf(
            "job %0d carries whole beats (%0d LLRs)", t.index, t.tx_len));
      add_job(t);
      next = make_job(jobs.size(), KIND_GOOD, 1024);
      add_job(next);
      $display("every LLR without TLAST, then %s",
               empty_last ? "a TLAST beat without TKEEP" : "the next packet");
      fork
        drive_jobs(from);
        begin
          while (!t.id_known) @(posedge clk);
          send_llrs(t, 0, t.tx_len, 1'b0, user_of(t));
          if (empty_last) send_beat({16{$urandom}}, '0, 1'b1, user_of(t));
          while (!next.id_known) @(posedge clk);
          send_llrs(next, 0, next.tx_len, 1'b1, user_of(next));
          stream_idle();
        end
      join
      drain("every LLR without TLAST");
    end
  endtask

  // A packet of a request that timed out arrives after 256 more requests, when its ID is in use
  // again. Its check word differs, so it is drained and the new request takes its own packet.
  task automatic run_id_wrap();
    tb_job lost;
    tb_job again;
    int from;
    int saved_gap;
    int saved_grp;
    saved_gap = gap_percent;
    saved_grp = grp_stall_percent;
    gap_percent = 0;
    grp_stall_percent = 0;
    input_timeout = 24'(40);
    from = jobs.size();
    lost = make_job(jobs.size(), KIND_SILENT, 256);
    add_job(lost);
    for (int n = 0; n < 255; n++) add_job(make_job(jobs.size(), KIND_GOOD, 128));
    again = make_job(jobs.size(), KIND_GOOD, 256);
    add_job(again);
    drops_expected++;
    $display("request ID reuse: job %0d times out, job %0d reuses ID %0d", lost.index, again.index,
             again.index % 256);
    fork
      drive_jobs(from);
      begin
        drive_stream(from, again.index - 1);
        while (!again.id_known) @(posedge clk);
        check(8'(again.id) == 8'(lost.id) && user_of(again) != user_of(lost), $sformatf(
              "job %0d reuses ID %0d with another check word", again.index, lost.id % 256));
        send_llrs(lost, 0, lost.tx_len, 1'b1, user_of(lost));
        send_llrs(again, 0, again.tx_len, 1'b1, user_of(again));
        stream_idle();
      end
    join
    drain("request ID reuse");
    input_timeout = 24'(TIMEOUT_CYCLES);
    gap_percent = saved_gap;
    grp_stall_percent = saved_grp;
  endtask

  // Reset in mid-packet, then a packet of the old epoch must be drained
  task automatic run_reset();
    tb_job t;
    tb_job stale;
    int from;
    $display("reset in mid-packet");
    from  = jobs.size();
    stale = make_job(jobs.size(), KIND_GOOD, 2048);
    add_job(stale);
    fork
      drive_jobs(from);
    join
    while (!stale.id_known) @(posedge clk);
    send_llrs(stale, 0, 64 * ((stale.tx_len - 1) / 64), 1'b0, user_of(stale));
    stream_idle();
    monitors_on = 1'b0;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    jobs.delete();
    owners.delete();
    failures.delete();
    session_base = req_count;
    rst_n <= 1'b1;
    @(posedge clk);
    monitors_on = 1'b1;
    epoch = 8'h3C;

    // The stale packet carries ID 0 with the old epoch's check word
    t = make_job(0, KIND_GOOD, 2048);
    t.junk = JUNK_NONE;
    add_job(t);
    drops_expected++;
    fork
      drive_jobs(0);
      begin
        while (!t.id_known) @(posedge clk);
        send_llrs(stale, 0, stale.tx_len, 1'b1, {tb_check_word(8'h00, t.id), 8'(t.id)});
        send_llrs(t, 0, t.tx_len, 1'b1, user_of(t));
        stream_idle();
      end
    join
    drain("after reset");
  endtask

  // Word of the former 8-bit rule, which folded EPOCH into the byte of the ID
  function automatic logic [7:0] folded_word(logic [7:0] ep, int number);
    logic [7:0] reversed;
    for (int b = 0; b < 8; b++) reversed[b] = number[7-b];
    return ep ^ reversed ^ 8'h5A ^ 8'(number >> 8);
  endfunction

  // A request with ID 0 is issued after 256 others and its packet held over a reset. The new
  // EPOCH is chosen so that an 8-bit folded word would give the first request after reset the
  // same ID and word. The held packet must be drained and counted, and the new request must take
  // its own packet, which has the same length.
  task automatic run_reset_epoch();
    tb_job held;
    tb_job next;
    logic [REQ_USER_W-1:0] held_user;
    logic [7:0] old_epoch;
    int from;
    int drops_before;
    int saved_gap;
    int saved_grp;
    saved_gap = gap_percent;
    saved_grp = grp_stall_percent;
    gap_percent = 0;
    grp_stall_percent = 0;
    input_timeout = '1;

    // Take the request number to a multiple of 256 with short jobs
    from = jobs.size();
    while (jobs.size() % 256 != 0 || jobs.size() == 0) begin
      add_job(make_job(jobs.size(), KIND_GOOD, 128, 1, 1, 128));
    end
    held = make_job(jobs.size(), KIND_GOOD, 1024, 0, 1, 1024);
    jobs.push_back(held);
    $display("reset with a held packet of an earlier epoch: %0d short jobs, then request %0d held",
             held.index - from, held.index);
    fork
      drive_jobs(from);
      drive_stream(from, held.index - 1);
    join
    while (!held.id_known) @(posedge clk);
    drain("requests before the held one");
    held_user   = user_of(held);
    old_epoch   = epoch;

    // Reset with the held request outstanding
    monitors_on = 1'b0;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    jobs.delete();
    owners.delete();
    failures.delete();
    session_base = req_count;
    rst_n <= 1'b1;
    @(posedge clk);
    monitors_on = 1'b1;
    epoch = old_epoch ^ 8'(held.id >> 8);
    input_timeout = 24'(TIMEOUT_CYCLES);

    // Send the held packet ahead of the new request's own one
    next = make_job(0, KIND_GOOD, 1024, 0, 1, 1024);
    add_job(next);
    drops_expected++;
    drops_before = drops_seen;
    fork
      drive_jobs(0);
      begin
        while (!next.id_known) @(posedge clk);
        check(8'(next.id) == 8'(held.id) && folded_word(old_epoch, held.id) == folded_word(
              epoch, next.id) && next.tx_len == held.tx_len, $sformatf(
              "request %0d of EPOCH %02x and request %0d of EPOCH %02x share ID and folded word",
              held.id,
              old_epoch,
              next.id,
              epoch
              ));
        check(held_user != user_of(next), $sformatf(
              "held TUSER %06x differs from the new request's %06x", held_user, user_of(next)));
        send_llrs(held, 0, held.tx_len, 1'b1, held_user);
        send_llrs(next, 0, next.tx_len, 1'b1, user_of(next));
        stream_idle();
      end
    join
    drain("reset with a held packet of an earlier epoch");
    check(drops_seen == drops_before + 1, $sformatf(
          "held packet of an earlier epoch: %0d drained packets counted, expected 1",
          drops_seen - drops_before
          ));
    gap_percent = saved_gap;
    grp_stall_percent = saved_grp;
  endtask

  `include "dv/unit/rate_rec/tb_rr_late.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    req_count = 0;
    session_base = 0;
    drops_seen = 0;
    drops_expected = 0;
    monitors_on = 1'b1;
    count_owed = 1'b0;
    owed_meets = 0;
    gap_percent = 10;
    grp_stall_percent = 10;
    req_stall_percent = 20;
    rep_stall_percent = 30;
    epoch = 8'h00;
    input_timeout = 24'(TIMEOUT_CYCLES);
    job_valid = 1'b0;
    job = '0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = 1'b0;
    s_tuser = '0;
    $display("rate recovery test, seed %0d", seed);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Reference rates and random masks at full rate
    gap_percent = 0;
    grp_stall_percent = 0;
    run_phase("full-rate random jobs", NUM_RANDOM / 2, 8192, 1'b0);

    // Random gaps and loader backpressure
    gap_percent = 15;
    grp_stall_percent = 25;
    run_phase("random jobs with gaps and backpressure", NUM_RANDOM / 2, 8192, 1'b0);

    run_directed();

    gap_percent = 8;
    grp_stall_percent = 15;
    run_phase("mixed protocol errors", NUM_MIXED, 2048, 1'b1);

    run_timeout_sweep();

    run_timeout_corners();

    run_timeout_held();

    run_last_cycle();

    run_timeout_write();

    run_long_rest();

    run_end_without_last();

    // Repetition: directed cases at every REP, the longest packet, and random jobs of mixed REP
    gap_percent = 5;
    grp_stall_percent = 10;
    for (int rep = 1; rep <= REP_MAX; rep++) run_rep_directed(rep);
    gap_percent = 0;
    grp_stall_percent = 0;
    run_longest();
    gap_percent = 10;
    grp_stall_percent = 15;
    run_phase("random jobs of mixed REP", NUM_RANDOM / 2, 8192, 1'b0, 0);
    gap_percent = 8;
    grp_stall_percent = 15;
    run_phase("mixed protocol errors of mixed REP", NUM_MIXED / 2, 2048, 1'b1, 0);

    run_id_wrap();

    run_late_packets();

    run_reset();

    run_reset_epoch();

    check(drops_seen == drops_expected, $sformatf(
          "drained packets %0d, expected %0d", drops_seen, drops_expected));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run after a fixed number of cycles; this is the test's verdict, not a wall-clock limit
  localparam int WATCHDOG_CYCLES = 68_000;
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
