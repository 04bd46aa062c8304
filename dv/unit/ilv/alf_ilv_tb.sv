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
  localparam int NET_WIDTH = EXT_ELEM_W;
  localparam int SETUP_LIMIT = 64;
  localparam int WARM_LEN = 16;
  localparam int WARM_STEPS = WARM_LEN / 2;
  localparam int WARM_COUPLES = 8;

  int   passed = 0;
  int   failed = 0;
  int   errors = 0;
  int   checks = 0;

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
  logic [CODE_W-1:0] code;
  logic [JOB_WIN_W-1:0] num_windows;
  logic [K_W-1:0] win_steps;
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
      .code       (code),
      .num_windows(num_windows),
      .win_steps  (win_steps),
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
      .code       (code),
      .num_windows(num_windows),
      .win_steps  (win_steps),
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
    checks++;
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

  // Windows of a block, halved for a duo-binary block whose window is not a multiple of 4 couples
  function automatic int expected_windows(int lanes, int k_value, bit duo);
    int windows_m;
    windows_m = (k_value / 32 < lanes) ? k_value / 32 : lanes;
    if (duo && windows_m > 1 && (k_value / (2 * windows_m)) % 4 != 0) windows_m = windows_m / 2;
    return windows_m;
  endfunction

  // Set up the generator and check M, N and P mod M
  task automatic run_setup(int lanes, int k_value, int p_value, int s_value[4], bit duo = 1'b0);
    int windows_expected;
    int cycles;
    use_big = (lanes == BIG_LANES);
    windows_expected = expected_windows(lanes, k_value, duo);
    @(negedge clk);
    k = K_W'(k_value);
    p = P_W'(p_value);
    for (int l = 0; l < 4; l++) s[l] = P_W'(s_value[l]);
    code = duo ? CODE_DUO : CODE_BINARY;
    num_windows = JOB_WIN_W'(windows_expected);
    win_steps = K_W'(k_value / (2 * windows_expected));
    setup_start = 1'b1;
    @(negedge clk);
    setup_start = 1'b0;
    cycles = 1;
    while (!agen_setup_done() && cycles < SETUP_LIMIT + 2) begin
      @(negedge clk);
      cycles++;
    end
    check(cycles <= SETUP_LIMIT, $sformatf("setup took %0d cycles", cycles));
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
    code = CODE_W'($urandom());
    num_windows = JOB_WIN_W'($urandom());
    win_steps = K_W'($urandom());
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

  // Couple interleaver over K/2, from the specification's formula
  function automatic int couple_pi(int couples, int p_value, int s_value[4], int x);
    longint v;
    v = longint'(p_value) * longint'(x) + longint'(s_value[x%4]);
    return int'(v % longint'(couples));
  endfunction

  // Mod-4 rule and parity rule of a duo-binary set
  function automatic bit mod4_rule(int p_value, int s_value[4]);
    int classes = 0;
    for (int l = 0; l < 4; l++) classes |= 1 << ((p_value * l + s_value[l]) % 4);
    return classes == 15;
  endfunction

  function automatic bit parity_rule(int s_value[4]);
    return (s_value[0] % 2 == s_value[3] % 2) && (s_value[1] % 2 == s_value[2] % 2);
  endfunction

  // Run one duo-binary half-iteration with random stalls and check every address set. Forward
  // couple x = c - 8 goes to ports 0 and 1, backward couple t = W + 7 - c to ports 2 and 3.
  task automatic run_duo_half(chandle job, int k_value, int p_value, int s_value[4], bit d2,
                              bit bijective, output int collisions);
    int windows_m;
    int couples_w;
    int couples_k;
    int steps;
    int issued;
    int checked;
    int pending;
    bit pending_valid;
    bit seen[2][];
    windows_m = agen_windows();
    couples_w = agen_win_len() / 2;
    couples_k = k_value / 2;
    steps = couples_w + WARM_COUPLES;
    seen[0] = new[couples_k];
    seen[1] = new[couples_k];
    issued = 0;
    checked = 0;
    collisions = 0;
    pending_valid = 1'b0;
    pending = 0;
    while (checked < steps) begin
      @(negedge clk);

      // Check the set of the previous advance
      check(agen_valid() == pending_valid, $sformatf(
            "addr_valid %0d, expected %0d", agen_valid(), pending_valid));
      if (pending_valid && agen_valid()) begin
        int rot_expected [4];
        int cls_expected [4];
        int row_expected [4];
        bit clash;
        int classes_used;
        for (int port = 0; port < 4; port++) begin
          int x;
          int v;
          int offset;
          x = (port < 2) ? pending - WARM_COUPLES : couples_w + WARM_COUPLES - 1 - pending;

          // Take a couple outside the window from the neighbouring window, modulo K/2 in D2
          if (d2) begin
            int local_x;
            local_x = (x + couples_k) % couples_k;
            v = couple_pi(couples_k, p_value, s_value, local_x);
            check(alf_dpi_pi(job, local_x) == v, $sformatf(
                  "model pi(%0d) = %0d, formula %0d", local_x, alf_dpi_pi(job, local_x), v));
            rot_expected[port] = v / couples_w;
          end else begin
            v = x + couples_w;
            rot_expected[port] = (v / couples_w + windows_m - 1) % windows_m;
          end
          offset = v % couples_w;
          cls_expected[port] = 2 * (offset % 2) + port % 2;
          row_expected[port] = offset / 2;
          check(agen_rot(port) == rot_expected[port] && agen_cls(port
                ) == cls_expected[port] && agen_row(port) == row_expected[port], $sformatf(
                "duo %s c %0d port %0d x %0d: rot %0d cls %0d row %0d, expected %0d %0d %0d",
                d2 ? "D2" : "D1",
                pending,
                port,
                x,
                agen_rot(
                    port
                ),
                agen_cls(
                    port
                ),
                agen_row(
                    port
                ),
                rot_expected[port],
                cls_expected[port],
                row_expected[port]
                ));
        end

        // Two ports on one class only when both couples share a parity
        clash = 1'b0;
        classes_used = 0;
        for (int a = 0; a < 4; a++) begin
          classes_used |= 1 << agen_cls(a);
          for (int b = a + 1; b < 4; b++) if (cls_expected[a] == cls_expected[b]) clash = 1'b1;
        end
        if (!clash) check(classes_used == 15, $sformatf("class clash at c %0d", pending));
        check(agen_collision() == (d2 && clash), $sformatf(
              "collision %0d at c %0d, expected %0d", agen_collision(), pending, d2 && clash));
        collisions += int'(agen_collision());

        // Mark the natural couple of every lane from the A halves, outside the warm-up
        for (int port = 0; port < 4 && pending >= WARM_COUPLES; port += 2) begin
          for (int lane = 0; lane < windows_m; lane++) begin
            int natural;
            natural = ((lane + agen_rot(port)) % windows_m) * couples_w + 2 * agen_row(port) +
                agen_cls(port) / 2;
            if (natural < couples_k) begin
              if (seen[port/2][natural] && bijective)
                check(0, $sformatf("couple %0d hit twice", natural));
              seen[port/2][natural] = 1'b1;
            end else begin
              check(0, $sformatf("couple %0d beyond K/2", natural));
            end
          end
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
      for (int i = 0; i < couples_k; i++) missing += int'(!seen[0][i]) + int'(!seen[1][i]);
      check(missing == 0, $sformatf("%0d natural couples never addressed", missing));
    end
  endtask

  // One duo-binary case: setup, then D1, D2 and D1
  task automatic run_duo_case(string name, int lanes, int k_value, int p_value, int s_value[4]);
    chandle job;
    int errors_at_start;
    int windows_m;
    int model_windows;
    int model_steps;
    int collisions;
    int d2_collisions;
    int d2_sets;
    bit bijective;
    bit parity_ok;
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
    alf_dpi_job_set_code(job, 1);

    // Window split and rules, the testbench's own against the model's
    windows_m = expected_windows(lanes, k_value, 1'b1);
    bijective = gcd(p_value, k_value / 2) == 1 && mod4_rule(p_value, s_value);
    parity_ok = parity_rule(s_value);
    model_windows = alf_dpi_job_windows(job);
    model_steps = alf_dpi_job_win_steps(job);
    check(model_windows == windows_m && model_steps == k_value / (2 * windows_m), $sformatf(
          "model M %0d W %0d, expected %0d %0d",
          model_windows,
          model_steps,
          windows_m,
          k_value / (2 * windows_m)
          ));
    check((alf_dpi_ilv_bijective(job) != 0) == bijective, "model bijection differs");
    check((alf_dpi_duo_rules_ok(job) != 0) == (mod4_rule(p_value, s_value) && parity_ok),
          "model duo-binary rules differ");

    run_setup(lanes, k_value, p_value, s_value, 1'b1);
    run_duo_half(job, k_value, p_value, s_value, 1'b0, 1'b1, collisions);
    check(collisions == 0, "collision in D1");
    run_duo_half(job, k_value, p_value, s_value, 1'b1, bijective, d2_collisions);
    d2_sets = k_value / (2 * windows_m) + WARM_COUPLES;
    if (parity_ok)
      check(d2_collisions == 0, $sformatf("%0d collisions under the parity rule", d2_collisions));
    else check(d2_collisions > 0, "parity rule fails but no collision");
    run_duo_half(job, k_value, p_value, s_value, 1'b0, 1'b1, collisions);
    alf_dpi_job_free(job);
    note = "";
    if (!bijective) note = {note, ", not bijective"};
    if (!parity_ok)
      note = {
        note, $sformatf(", parity rule fails, %0d of %0d D2 sets collide", d2_collisions, d2_sets)
      };
    finish_case($sformatf(
                "duo %s, L %0d, K %0d, M %0d, W %0d, P %0d, S [%0d %0d %0d %0d]%s",
                name,
                lanes,
                k_value,
                windows_m,
                k_value / (2 * windows_m),
                p_value,
                s_value[0],
                s_value[1],
                s_value[2],
                s_value[3],
                note
                ), errors_at_start);
  endtask

  // Random duo-binary K that the checker accepts, P coprime with K/2 and S that keeps both rules
  task automatic run_random_duo_case(int lanes);
    int k_value;
    int couples_w;
    int p_value;
    int s_value[4];
    int order[4];
    do begin
      k_value   = 128 * $urandom_range(64, 1);
      couples_w = k_value / (2 * expected_windows(lanes, k_value, 1'b1));
    end while (k_value % 7 == 0 || couples_w > 8192 / (2 * lanes));
    do p_value = $urandom_range(k_value / 2 - 1, 1); while (gcd(p_value, k_value / 2) != 1);
    order = '{0, 1, 2, 3};
    do order.shuffle(); while (order[0] % 2 == order[3] % 2 || order[1] % 2 == order[2] % 2);
    for (int l = 0; l < 4; l++) begin
      int base = $urandom_range(k_value / 8 - 1) * 4;
      s_value[l] = base + (((order[l] - p_value * l) % 4 + 4) % 4);
    end
    run_duo_case("random", lanes, k_value, p_value, s_value);
  endtask

  // Reset in mid duo-binary D2, then a binary and a duo-binary setup
  task automatic run_duo_reset_case();
    int errors_at_start;
    int s_value[4] = '{0, 2, 4, 6};
    int collisions;
    chandle job;
    errors_at_start = errors;
    job = alf_dpi_job_new(1152, BIG_LANES, 443, 0, 2, 4, 6, 1, 1, 1, 8, 0, 0, 1, 0, 16);
    alf_dpi_job_set_code(job, 1);
    run_setup(BIG_LANES, 1152, 443, s_value, 1'b1);
    @(negedge clk);
    adv = 1'b1;
    hi_start = 1'b1;
    hi_d2 = 1'b1;
    @(negedge clk);
    hi_start = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    adv   = 1'b0;
    #0.5;
    check(!big_addr_valid && !big_setup_done && !big_collision, "outputs not cleared by reset");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    run_setup(BIG_LANES, 1152, 443, s_value);
    run_setup(BIG_LANES, 1152, 443, s_value, 1'b1);
    run_duo_half(job, 1152, 443, s_value, 1'b1, 1'b1, collisions);
    check(collisions == 0, "collision after reset");
    alf_dpi_job_free(job);
    finish_case("reset in mid duo-binary half-iteration", errors_at_start);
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

  // Duo-binary couples, each split into two 12-bit halves on neighbouring classes, written and
  // read back at one rotation per couple
  task automatic run_couple_net_case(int trials);
    int errors_at_start;
    int windows_m;
    int fwd_parity;
    int fwd_rot;
    int bwd_rot;
    logic [1:0][BIG_LANES-1:0][2*NET_WIDTH-1:0] words;
    rows_t memory;
    errors_at_start = errors;
    for (int trial = 0; trial < trials; trial++) begin
      windows_m = $urandom_range(BIG_LANES, 1);
      fwd_parity = $urandom_range(1);
      fwd_rot = $urandom_range(windows_m - 1);
      bwd_rot = $urandom_range(windows_m - 1);
      foreach (words[dir, lane]) words[dir][lane] = (2 * NET_WIDTH)'($urandom());

      // Write the halves, A in the even class and B in the odd one
      @(negedge clk);
      net_windows = BIG_WIN_W'(windows_m);
      net_cls = {
        2'(2 * (1 - fwd_parity) + 1),
        2'(2 * (1 - fwd_parity)),
        2'(2 * fwd_parity + 1),
        2'(2 * fwd_parity)
      };
      net_rot = {
        BIG_WIN_W'(bwd_rot), BIG_WIN_W'(bwd_rot), BIG_WIN_W'(fwd_rot), BIG_WIN_W'(fwd_rot)
      };
      for (int lane = 0; lane < BIG_LANES; lane++) begin
        write_in[0][lane] = words[0][lane][NET_WIDTH-1:0];
        write_in[1][lane] = words[0][lane][2*NET_WIDTH-1:NET_WIDTH];
        write_in[2][lane] = words[1][lane][NET_WIDTH-1:0];
        write_in[3][lane] = words[1][lane][2*NET_WIDTH-1:NET_WIDTH];
      end
      net_valid = 1'b1;
      @(negedge clk);
      net_valid = 1'b0;
      check(write_we == 4'b1111, $sformatf("couple write enables %b", write_we));
      foreach (memory[c, lane]) memory[c][lane] = NET_WIDTH'($urandom());
      for (int c = 0; c < 4; c++) begin
        for (int lane = 0; lane < windows_m; lane++) memory[c][lane] = write_out[c][lane];
      end
      for (int dir = 0; dir < 2; dir++) begin
        int parity = (dir == 0) ? fwd_parity : 1 - fwd_parity;
        int rot = (dir == 0) ? fwd_rot : bwd_rot;
        for (int lane = 0; lane < windows_m; lane++) begin
          int column = (lane + rot) % windows_m;
          check({memory[2*parity+1][column], memory[2*parity][column]} == words[dir][lane],
                $sformatf(
                "couple %0d of lane %0d not in classes %0d and %0d at lane %0d, M %0d",
                dir,
                lane,
                2 * parity,
                2 * parity + 1,
                column,
                windows_m
                ));
        end
      end

      // Read both couples back and join their halves
      read_in   = memory;
      net_valid = 1'b1;
      @(negedge clk);
      net_valid = 1'b0;
      for (int lane = 0; lane < BIG_LANES; lane++) begin
        logic [1:0][2*NET_WIDTH-1:0] joined;
        joined[0] = {read_out[1][lane], read_out[0][lane]};
        joined[1] = {read_out[3][lane], read_out[2][lane]};
        for (int dir = 0; dir < 2; dir++) begin
          check(joined[dir] == ((lane < windows_m) ? words[dir][lane] : '0), $sformatf(
                "couple %0d round trip lane %0d, M %0d", dir, lane, windows_m));
        end
      end
    end
    finish_case($sformatf("bank network, %0d couple round trips", trials), errors_at_start);
  endtask

  initial begin
    int seed;
    int binary_checks;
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
    code = CODE_BINARY;
    num_windows = '0;
    win_steps = '0;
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
    run_couple_net_case(500);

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

    binary_checks = checks;
    $display("ilv: duo-binary reference interleaver");
    run_duo_case("reference", BIG_LANES, 128, 9, s_ref);
    run_duo_case("reference", SMALL_LANES, 128, 9, s_ref);

    $display("ilv: duo-binary window counts that are not powers of two");
    run_duo_case("M 12", BIG_LANES, 384, 25, '{1, 3, 5, 3});
    run_duo_case("M 20", BIG_LANES, 640, 77, '{100, 302, 4, 2});
    run_duo_case("M 28", BIG_LANES, 896, 131, '{443, 3, 7, 439});

    $display("ilv: duo-binary full and halved windows");
    run_duo_case("W 16", BIG_LANES, 1024, 9, s_ref);
    run_duo_case("W 16", SMALL_LANES, 1024, 9, s_ref);
    run_duo_case("16 windows", BIG_LANES, 1152, 443, '{0, 2, 4, 6});
    run_duo_case("W 144", SMALL_LANES, 1152, 443, '{0, 2, 4, 6});
    run_duo_case("16 windows", BIG_LANES, 1920, 77, '{901, 14, 950, 3});
    run_duo_case("16 windows", BIG_LANES, 3968, 1001, '{17, 302, 1100, 1501});
    run_duo_case("W 496", SMALL_LANES, 3968, 1001, '{17, 302, 1100, 1501});
    run_duo_case("W 128", BIG_LANES, 8192, 4095, '{4094, 4094, 4090, 4094});
    run_duo_case("W 1024", SMALL_LANES, 8192, 1001, '{17, 302, 1100, 1501});

    $display("ilv: duo-binary sets that break a rule");
    run_duo_case("parity rule", BIG_LANES, 1024, 9, '{0, 2, 3, 3});
    run_duo_case("mod-4 and parity rules", BIG_LANES, 1024, 1, '{0, 0, 2, 1});
    run_duo_case("mod-4 rule", BIG_LANES, 1024, 1, '{0, 0, 2, 2});
    run_duo_reset_case();

    $display("ilv: duo-binary random permutations");
    for (int i = 0; i < 12; i++) run_random_duo_case((i % 2 == 0) ? BIG_LANES : SMALL_LANES);

    $display("ilv: %0d checks, %0d of them on duo-binary address sets", checks,
             checks - binary_checks);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run after a fixed number of cycles; this is the test's verdict, not a wall-clock limit
  localparam int WATCHDOG_CYCLES = 165_000;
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
