// Interleaver address generator and bank network testbench

module alf_ilv_tb;
  import alf_pkg::*;
  import alf_model_dpi_pkg::*;

  localparam int BIG_LANES = 32;
  localparam int SMALL_LANES = 4;
  localparam int BIG_WIN_W = $clog2(BIG_LANES + 1);
  localparam int SMALL_WIN_W = $clog2(SMALL_LANES + 1);
  localparam int BIG_ROW_W = $clog2(8192 / BIG_LANES / 4);
  localparam int SMALL_ROW_W = $clog2(8192 / SMALL_LANES / 4);
  localparam int NET_WIDTH = 8;
  localparam int SETUP_LIMIT = 64;
  localparam int WARM_LEN = 16;
  localparam int WARM_STEPS = WARM_LEN / 2;

  int   passed = 0;
  int   failed = 0;
  int   errors = 0;

  logic clk;
  logic rst_n = 1'b0;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Shared setup inputs
  logic setup_start;
  logic [K_W-1:0] k;
  logic [P_W-1:0] p;
  logic [3:0][P_W-1:0] s;
  logic hi_start;
  logic hi_d2;
  logic adv;

  // Address generator, 32 lanes
  logic big_setup_done;
  logic [BIG_WIN_W-1:0] big_windows;
  logic [K_W-1:0] big_win_len;
  logic [BIG_WIN_W-1:0] big_p_mod_m;
  logic big_addr_valid;
  logic [3:0][1:0] big_addr_cls;
  logic [3:0][BIG_ROW_W-1:0] big_addr_row;
  logic [3:0][BIG_WIN_W-1:0] big_addr_rot;
  logic big_collision;

  alf_ilv_agen #(
      .NUM_LANES(BIG_LANES),
      .K_MAX    (8192)
  ) u_agen_big (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup_start(setup_start && use_big),
      .k          (k),
      .p          (p),
      .s          (s),
      .setup_done (big_setup_done),
      .windows    (big_windows),
      .win_len    (big_win_len),
      .p_mod_m    (big_p_mod_m),
      .hi_start   (hi_start && use_big),
      .hi_d2      (hi_d2),
      .adv        (adv && use_big),
      .addr_valid (big_addr_valid),
      .addr_cls   (big_addr_cls),
      .addr_row   (big_addr_row),
      .addr_rot   (big_addr_rot),
      .collision  (big_collision)
  );

  // Address generator, 4 lanes
  logic small_setup_done;
  logic [SMALL_WIN_W-1:0] small_windows;
  logic [K_W-1:0] small_win_len;
  logic [SMALL_WIN_W-1:0] small_p_mod_m;
  logic small_addr_valid;
  logic [3:0][1:0] small_addr_cls;
  logic [3:0][SMALL_ROW_W-1:0] small_addr_row;
  logic [3:0][SMALL_WIN_W-1:0] small_addr_rot;
  logic small_collision;
  logic use_big;

  alf_ilv_agen #(
      .NUM_LANES(SMALL_LANES),
      .K_MAX    (8192)
  ) u_agen_small (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup_start(setup_start && !use_big),
      .k          (k),
      .p          (p),
      .s          (s),
      .setup_done (small_setup_done),
      .windows    (small_windows),
      .win_len    (small_win_len),
      .p_mod_m    (small_p_mod_m),
      .hi_start   (hi_start && !use_big),
      .hi_d2      (hi_d2),
      .adv        (adv && !use_big),
      .addr_valid (small_addr_valid),
      .addr_cls   (small_addr_cls),
      .addr_row   (small_addr_row),
      .addr_rot   (small_addr_rot),
      .collision  (small_collision)
  );

  // Bank networks, read and write
  logic [BIG_WIN_W-1:0] net_windows;
  logic net_valid;
  logic [3:0][1:0] net_cls;
  logic [3:0][BIG_WIN_W-1:0] net_rot;
  logic [3:0][BIG_LANES-1:0][NET_WIDTH-1:0] read_in;
  logic read_out_valid;
  logic [3:0][BIG_LANES-1:0][NET_WIDTH-1:0] read_out;
  logic [3:0] read_we;
  logic [3:0][BIG_LANES-1:0][NET_WIDTH-1:0] write_in;
  logic write_out_valid;
  logic [3:0][BIG_LANES-1:0][NET_WIDTH-1:0] write_out;
  logic [3:0] write_we;

  alf_bank_net #(
      .NUM_LANES(BIG_LANES),
      .WIDTH    (NET_WIDTH),
      .WRITE    (1'b0)
  ) u_net_read (
      .clk      (clk),
      .rst_n    (rst_n),
      .windows  (net_windows),
      .in_valid (net_valid),
      .sel_cls  (net_cls),
      .sel_rot  (net_rot),
      .in_data  (read_in),
      .out_valid(read_out_valid),
      .out_data (read_out),
      .out_we   (read_we)
  );

  alf_bank_net #(
      .NUM_LANES(BIG_LANES),
      .WIDTH    (NET_WIDTH),
      .WRITE    (1'b1)
  ) u_net_write (
      .clk      (clk),
      .rst_n    (rst_n),
      .windows  (net_windows),
      .in_valid (net_valid),
      .sel_cls  (net_cls),
      .sel_rot  (net_rot),
      .in_data  (write_in),
      .out_valid(write_out_valid),
      .out_data (write_out),
      .out_we   (write_we)
  );

  // Report one check
  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("  error: %s", what);
    end
  endfunction

  // Close one test case
  task automatic finish_case(string name, int case_errors_at_start);
    if (errors == case_errors_at_start) begin
      passed++;
      $display("pass: %s", name);
    end else begin
      failed++;
      $display("FAIL: %s (%0d errors)", name, errors - case_errors_at_start);
    end
  endtask

  function automatic int gcd(int a, int b);
    while (b != 0) begin
      int t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  // Agen view through the selected instance
  function automatic int agen_windows();
    return use_big ? int'(big_windows) : int'(small_windows);
  endfunction
  function automatic int agen_win_len();
    return use_big ? int'(big_win_len) : int'(small_win_len);
  endfunction
  function automatic int agen_p_mod_m();
    return use_big ? int'(big_p_mod_m) : int'(small_p_mod_m);
  endfunction
  function automatic bit agen_setup_done();
    return use_big ? big_setup_done : small_setup_done;
  endfunction
  function automatic bit agen_valid();
    return use_big ? big_addr_valid : small_addr_valid;
  endfunction
  function automatic bit agen_collision();
    return use_big ? big_collision : small_collision;
  endfunction
  function automatic int agen_cls(int port);
    return use_big ? int'(big_addr_cls[port]) : int'(small_addr_cls[port]);
  endfunction
  function automatic int agen_row(int port);
    return use_big ? int'(big_addr_row[port]) : int'(small_addr_row[port]);
  endfunction
  function automatic int agen_rot(int port);
    return use_big ? int'(big_addr_rot[port]) : int'(small_addr_rot[port]);
  endfunction

  // Set up the generator and check M, N and P mod M
  task automatic run_setup(int lanes, int k_value, int p_value, int s_value[4]);
    int windows_expected;
    int cycles;
    use_big = (lanes == BIG_LANES);
    @(negedge clk);
    k = K_W'(k_value);
    p = P_W'(p_value);
    for (int l = 0; l < 4; l++) s[l] = P_W'(s_value[l]);
    setup_start = 1'b1;
    @(negedge clk);
    setup_start = 1'b0;
    cycles = 1;
    while (!agen_setup_done() && cycles < SETUP_LIMIT + 2) begin
      @(negedge clk);
      cycles++;
    end
    check(cycles <= SETUP_LIMIT, $sformatf("setup took %0d cycles", cycles));
    windows_expected = (k_value / 32 < lanes) ? k_value / 32 : lanes;
    check(agen_windows() == windows_expected, $sformatf(
          "windows %0d, expected %0d", agen_windows(), windows_expected));
    check(agen_win_len() == k_value / windows_expected, $sformatf(
          "win_len %0d, expected %0d", agen_win_len(), k_value / windows_expected));
    check(agen_p_mod_m() == p_value % windows_expected, $sformatf(
          "p_mod_m %0d, expected %0d", agen_p_mod_m(), p_value % windows_expected));
    // Setup inputs change after setup_done to prove that nothing reads them later
    k = K_W'($urandom());
    p = P_W'($urandom());
    s = (4 * P_W)'({$urandom(), $urandom()});
  endtask

  // Run one half-iteration with random stalls and check every address set
  task automatic run_half(chandle job, int k_value, bit d2, bit bijective, bit expect_collision,
                          bit first_collision_only);
    int windows_m;
    int len_n;
    int steps;
    int issued;
    int checked;
    int pending;
    bit pending_valid;
    bit seen[2][];
    int offsets[4];
    windows_m = agen_windows();
    len_n = agen_win_len();
    steps = len_n / 2 + WARM_STEPS;
    seen[0] = new[k_value];
    seen[1] = new[k_value];
    issued = 0;
    checked = 0;
    pending_valid = 1'b0;
    pending = 0;
    while (checked < steps) begin
      @(negedge clk);

      // Check the set of the previous advance
      check(agen_valid() == pending_valid, $sformatf(
            "addr_valid %0d, expected %0d", agen_valid(), pending_valid));
      if (pending_valid && agen_valid()) begin
        int classes_used;
        offsets[0]   = 2 * pending - WARM_LEN;
        offsets[1]   = 2 * pending - WARM_LEN + 1;
        offsets[2]   = 2 * (steps - 1 - pending);
        offsets[3]   = 2 * (steps - 1 - pending) + 1;
        classes_used = 0;
        for (int port = 0; port < 4; port++) begin
          int v;
          int rot_expected;
          int off_expected;
          // Take an offset outside the window from the neighbouring window, modulo K in D2
          if (d2) begin
            v = alf_dpi_pi(job, (offsets[port] + k_value) % k_value);
            rot_expected = v / len_n;
            off_expected = v % len_n;
          end else begin
            v = offsets[port] + len_n;
            rot_expected = (v / len_n + windows_m - 1) % windows_m;
            off_expected = v % len_n;
          end
          check(agen_rot(port) == rot_expected && agen_cls(port) == off_expected % 4 && agen_row(
                port) == off_expected / 4, $sformatf(
                "%s c %0d port %0d x %0d: rot %0d cls %0d row %0d, expected %0d %0d %0d",
                d2 ? "D2" : "D1",
                pending,
                port,
                offsets[port],
                agen_rot(
                    port
                ),
                agen_cls(
                    port
                ),
                agen_row(
                    port
                ),
                rot_expected,
                off_expected % 4,
                off_expected / 4
                ));
          classes_used |= 1 << agen_cls(port);

          // Mark the natural position of every lane, forward and backward ports apart, outside the warm-up
          for (int lane = 0; lane < windows_m && pending >= WARM_STEPS; lane++) begin
            int natural;
            natural = ((lane + agen_rot(port)) % windows_m) * len_n + agen_cls(port) +
                4 * agen_row(port);
            if (natural < k_value) begin
              if (seen[port/2][natural] && bijective)
                check(0, $sformatf("position %0d hit twice", natural));
              seen[port/2][natural] = 1'b1;
            end else begin
              check(0, $sformatf("position %0d beyond K", natural));
            end
          end
        end
        if (bijective) check(classes_used == 15, $sformatf("class clash at c %0d", pending));
        if (!first_collision_only || pending == 0) begin
          check(agen_collision() == (d2 && expect_collision), $sformatf(
                "collision %0d at c %0d", agen_collision(), pending));
        end
        checked++;
      end

      // Advance, with a stall one cycle in eight
      pending_valid = 1'b0;
      hi_start = 1'b0;
      adv = 1'b0;
      if (issued < steps && ($urandom_range(7) != 0 || issued == 0)) begin
        adv = 1'b1;
        hi_start = (issued == 0);
        hi_d2 = d2;
        pending = issued;
        pending_valid = 1'b1;
        issued++;
      end
    end
    @(negedge clk);
    adv = 1'b0;
    hi_start = 1'b0;
    if (bijective) begin
      int missing = 0;
      for (int i = 0; i < k_value; i++) missing += int'(!seen[0][i]) + int'(!seen[1][i]);
      check(missing == 0, $sformatf("%0d natural positions never addressed", missing));
    end
  endtask

  // One full case: setup, then D1 and D2
  task automatic run_case(string name, int lanes, int k_value, int p_value, int s_value[4]);
    chandle job;
    int errors_at_start;
    bit bijective;
    bit clash;
    int classes;
    string note;
    errors_at_start = errors;
    job = alf_dpi_job_new(
        k_value,
        lanes,
        p_value,
        s_value[0],
        s_value[1],
        s_value[2],
        s_value[3],
        1,
        1,
        1,
        8,
        0,
        0,
        1,
        0,
        16
    );
    bijective = alf_dpi_ilv_bijective(job) != 0;
    note = bijective ? "" : ", not bijective";
    classes = 0;
    for (int l = 0; l < 4; l++) classes |= 1 << ((p_value * l + s_value[l]) % 4);
    clash = (classes != 15);
    run_setup(lanes, k_value, p_value, s_value);
    run_half(job, k_value, 1'b0, 1'b1, clash, 1'b0);
    run_half(job, k_value, 1'b1, bijective, clash, 1'b0);
    run_half(job, k_value, 1'b0, 1'b1, clash, 1'b0);
    alf_dpi_job_free(job);
    finish_case($sformatf(
                "%s, L %0d, K %0d, P %0d, S [%0d %0d %0d %0d]%s",
                name,
                lanes,
                k_value,
                p_value,
                s_value[0],
                s_value[1],
                s_value[2],
                s_value[3],
                note
                ), errors_at_start);
  endtask

  // Random coprime P and contention-free S
  task automatic run_random_case(int lanes, int k_value);
    int p_value;
    int s_value[4];
    int order[4];
    do p_value = $urandom_range(k_value - 1, 1); while (gcd(p_value, k_value) != 1);
    order = '{0, 1, 2, 3};
    order.shuffle();
    for (int l = 0; l < 4; l++) begin
      int base = $urandom_range(k_value / 4 - 1) * 4;
      s_value[l] = base + (((order[l] - p_value * l) % 4 + 4) % 4);
    end
    run_case("random", lanes, k_value, p_value, s_value);
  endtask

  function automatic int random_k();
    int value;
    do value = 128 * $urandom_range(64, 1); while (value % 7 == 0);
    return value;
  endfunction

  // Collision flag on the very first D2 set
  task automatic run_collision_case();
    chandle job;
    int errors_at_start;
    int s_value[4] = '{3, 13, 27, 6};
    errors_at_start = errors;
    job = alf_dpi_job_new(1024, BIG_LANES, 9, 3, 13, 27, 6, 1, 1, 1, 8, 0, 0, 1, 0, 16);
    run_setup(BIG_LANES, 1024, 9, s_value);
    @(negedge clk);
    adv = 1'b1;
    hi_start = 1'b1;
    hi_d2 = 1'b1;
    @(negedge clk);
    adv = 1'b0;
    hi_start = 1'b0;
    check(big_addr_valid && big_collision, "collision not flagged on the first D2 set");
    run_half(job, 1024, 1'b1, 1'b0, 1'b1, 1'b0);
    alf_dpi_job_free(job);
    finish_case("collision, L 32, K 1024, P 9, S [3 13 27 6]", errors_at_start);
  endtask

  // Reset in mid half-iteration, then setup in the first cycle after reset
  task automatic run_reset_case();
    int errors_at_start;
    int s_value[4] = '{3, 13, 27, 5};
    chandle job;
    errors_at_start = errors;
    job = alf_dpi_job_new(1024, BIG_LANES, 9, 3, 13, 27, 5, 1, 1, 1, 8, 0, 0, 1, 0, 16);
    run_setup(BIG_LANES, 1024, 9, s_value);
    @(negedge clk);
    adv = 1'b1;
    hi_start = 1'b1;
    hi_d2 = 1'b1;
    @(negedge clk);
    hi_start = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    adv   = 1'b0;
    #0.5;
    check(!big_addr_valid && !big_setup_done && !big_collision, "outputs not cleared by reset");
    check(!read_out_valid && !write_out_valid && write_we == '0, "bank network not cleared");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    run_setup(BIG_LANES, 1024, 9, s_value);
    run_half(job, 1024, 1'b1, 1'b1, 1'b0, 1'b0);
    alf_dpi_job_free(job);
    finish_case("reset in mid half-iteration", errors_at_start);
  endtask

  // Bank network reference
  typedef logic [3:0][BIG_LANES-1:0][NET_WIDTH-1:0] rows_t;

  function automatic rows_t read_reference(rows_t rows, logic [3:0][1:0] cls,
                                           logic [3:0][BIG_WIN_W-1:0] rot, int windows_m);
    rows_t result = '0;
    for (int port = 0; port < 4; port++) begin
      for (int lane = 0; lane < windows_m; lane++) begin
        result[port][lane] = rows[cls[port]][(lane+int'(rot[port]))%windows_m];
      end
    end
    return result;
  endfunction

  // Random traffic against the reference, then write-back followed by read-back
  task automatic run_net_case(int trials);
    int errors_at_start;
    rows_t expected_read;
    rows_t write_data;
    logic [3:0] expected_we;
    bit pending;
    int pending_windows;
    logic [3:0][1:0] pending_cls;
    logic [3:0][BIG_WIN_W-1:0] pending_rot;
    rows_t memory;
    errors_at_start = errors;
    pending = 1'b0;
    for (int trial = 0; trial <= trials; trial++) begin
      @(negedge clk);

      // Check the previous transfer
      check(read_out_valid == pending && write_out_valid == pending, "bank network out_valid");
      check(read_we == '0, "read network raised out_we");
      if (pending) begin
        check(read_out == expected_read, $sformatf("read data, M %0d", pending_windows));
        check(write_we == expected_we, $sformatf(
              "write enables %b, expected %b", write_we, expected_we));
        for (int c = 0; c < 4; c++) begin
          int winner = -1;
          for (int port = 3; port >= 0; port--) if (pending_cls[port] == 2'(c)) winner = port;
          if (winner >= 0) begin
            for (int lane = 0; lane < pending_windows; lane++) begin
              check(
                  write_out[c][(lane+int'(pending_rot[winner]))%pending_windows] ==
                        write_data[winner][lane],
                  $sformatf("write class %0d lane %0d, M %0d", c, lane, pending_windows));
            end
          end
        end
      end
      pending   = 1'b0;
      net_valid = 1'b0;
      if (trial < trials && $urandom_range(3) != 0) begin
        pending_windows = $urandom_range(BIG_LANES, 1);
        net_windows = BIG_WIN_W'(pending_windows);
        for (int port = 0; port < 4; port++) begin
          net_cls[port] = 2'($urandom());
          net_rot[port] = BIG_WIN_W'($urandom_range(pending_windows - 1));
        end
        for (int c = 0; c < 4; c++) begin
          for (int lane = 0; lane < BIG_LANES; lane++) begin
            read_in[c][lane]  = NET_WIDTH'($urandom());
            write_in[c][lane] = NET_WIDTH'($urandom());
          end
        end
        expected_read = read_reference(read_in, net_cls, net_rot, pending_windows);
        write_data = write_in;
        expected_we = '0;
        for (int port = 0; port < 4; port++) expected_we[net_cls[port]] = 1'b1;
        pending_cls = net_cls;
        pending_rot = net_rot;
        net_valid = 1'b1;
        pending = 1'b1;
      end
    end
    finish_case($sformatf("bank network, %0d random transfers", trials), errors_at_start);

    // Write-back lands where the read came from
    errors_at_start = errors;
    for (int trial = 0; trial < trials / 4; trial++) begin
      int order[4] = '{0, 1, 2, 3};
      order.shuffle();
      pending_windows = $urandom_range(BIG_LANES, 1);
      @(negedge clk);
      net_windows = BIG_WIN_W'(pending_windows);
      for (int port = 0; port < 4; port++) begin
        net_cls[port] = 2'(order[port]);
        net_rot[port] = BIG_WIN_W'($urandom_range(pending_windows - 1));
        for (int lane = 0; lane < BIG_LANES; lane++) write_in[port][lane] = NET_WIDTH'($urandom());
      end
      net_valid = 1'b1;
      @(negedge clk);
      net_valid = 1'b0;
      memory = '0;
      foreach (memory[c, lane]) memory[c][lane] = NET_WIDTH'($urandom());
      for (int c = 0; c < 4; c++) begin
        check(write_we[c], "write-back enable missing");
        for (int lane = 0; lane < pending_windows; lane++) memory[c][lane] = write_out[c][lane];
      end
      read_in   = memory;
      net_valid = 1'b1;
      @(negedge clk);
      net_valid = 1'b0;
      for (int port = 0; port < 4; port++) begin
        for (int lane = 0; lane < BIG_LANES; lane++) begin
          check(read_out[port][lane] == ((lane < pending_windows) ? write_in[port][lane] : '0),
                $sformatf("round trip port %0d lane %0d, M %0d", port, lane, pending_windows));
        end
      end
    end
    finish_case($sformatf("bank network, %0d write and read-back pairs", trials / 4),
                errors_at_start);
  endtask

  initial begin
    int seed;
    automatic int s_ref[4] = '{3, 13, 27, 5};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    setup_start = 1'b0;
    hi_start = 1'b0;
    hi_d2 = 1'b0;
    adv = 1'b0;
    use_big = 1'b1;
    k = '0;
    p = '0;
    s = '0;
    net_valid = 1'b0;
    net_windows = BIG_WIN_W'(1);
    net_cls = '0;
    net_rot = '0;
    read_in = '0;
    write_in = '0;
    $display("ilv: seed %0d", seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("ilv: bank network");
    run_net_case(2000);

    $display("ilv: reference interleaver");
    run_case("reference", BIG_LANES, 128, 9, s_ref);
    run_case("reference", SMALL_LANES, 128, 9, s_ref);

    $display("ilv: window counts that are not powers of two");
    run_case("M 12", BIG_LANES, 384, 25, '{1, 3, 5, 3});
    run_case("M 20", BIG_LANES, 640, 77, '{100, 602, 4, 2});
    run_case("M 28", BIG_LANES, 896, 131, '{895, 3, 7, 439});

    $display("ilv: full windows");
    run_case("N 32", BIG_LANES, 1024, 9, s_ref);
    run_case("N 36", BIG_LANES, 1152, 443, '{0, 2, 4, 6});
    run_case("N 256", BIG_LANES, 8192, 8191, '{8190, 8190, 8186, 8190});
    run_case("N 2048", SMALL_LANES, 8192, 1001, '{17, 302, 4100, 8001});

    $display("ilv: collision and reset");
    run_collision_case();
    run_reset_case();

    $display("ilv: random permutations");
    for (int i = 0; i < 12; i++) begin
      run_random_case((i % 2 == 0) ? BIG_LANES : SMALL_LANES, random_k());
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run after a fixed number of cycles; this is the test's verdict, not a wall-clock limit
  localparam int WATCHDOG_CYCLES = 80_000;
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
      wait (errors != 0 || failed != 0);
      $display("stopped at the first failed check");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
