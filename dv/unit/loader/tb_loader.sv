// Channel loader unit testbench

module tb_loader;
  import alf_pkg::*;

  localparam alf_cfg_t CFG = ALF_CFG_SHIP;
  localparam int NUM_ENGINES = int'(CFG.num_engines);
  localparam int NUM_LANES = int'(CFG.num_lanes);
  localparam int ROW_W = $clog2(CFG.k_max / (2 * CFG.num_lanes));
  localparam int NUM_BLOCKS = 40;
  localparam int WATCHDOG = 2000000;
  localparam int DUO_SIZES[4] = '{1152, 3968, 2176, 256};

  class tb_block;
    alf_job_t job;
    bit fail;
    logic [POS_W-1:0] pos[];
  endclass

  logic clk;
  logic rst_n = 1'b0;
  bit started = 1'b0;
  logic grp_valid;
  logic grp_ready;
  alf_grp_t grp;
  logic [NUM_ENGINES-1:0] ld_valid;
  logic [NUM_ENGINES-1:0] ld_ready;
  logic ld_sop;
  logic ld_eop;
  logic [ROW_W-1:0] ld_row;
  logic [NUM_LANES*STEP_W-1:0] ld_data;
  alf_job_t ld_job;

  alf_chan_loader #(
      .CFG(CFG)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .grp_valid(grp_valid),
      .grp_ready(grp_ready),
      .grp      (grp),
      .ld_valid (ld_valid),
      .ld_ready (ld_ready),
      .ld_sop   (ld_sop),
      .ld_eop   (ld_eop),
      .ld_row   (ld_row),
      .ld_data  (ld_data),
      .ld_job   (ld_job)
  );

  tb_block expected[$];
  int passed;
  int failed;
  int row_seen;
  int ready_percent;
  bit hold_engines;
  longint cycle_count;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Record one check
  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL: %s", what);
    end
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

  // Windows of a block by the rule of the algorithm specification: M = min(L, K/32), halved for
  // a duo-binary block whose window of K/(2M) couples is not a multiple of 4
  function automatic int spec_windows(int k, int code);
    int m;
    m = (k / 32 < NUM_LANES) ? k / 32 : NUM_LANES;
    if (code == 1 && (k / (2 * m)) % 4 != 0) m = m / 2;
    return m;
  endfunction

  // A duo-binary K whose halved window would exceed K_max/(2L) couples is rejected by the checker
  function automatic bit duo_k_allowed(int k);
    return k / (2 * spec_windows(k, 1)) <= int'(CFG.k_max) / (2 * NUM_LANES);
  endfunction

  // Build a block with random positions, of a given K and code when k_fixed is not 0
  function automatic tb_block make_block(bit fail, int k_fixed = 0, int code_fixed = -1);
    tb_block blk;
    int k;
    int p;
    int code;
    int m;
    blk  = new();
    code = (code_fixed >= 0) ? code_fixed : int'($urandom_range(0, 1));
    if (k_fixed != 0) k = k_fixed;
    else do k = 128 * $urandom_range(1, 64); while (k % 7 == 0 || (code == 1 && !duo_k_allowed(k)));
    do p = $urandom_range(1, k - 1); while (gcd(p, k) != 1);
    m = spec_windows(k, code);
    blk.job = '0;
    blk.job.k = K_W'(k);
    blk.job.p = P_W'(p);
    blk.job.code = CODE_W'(code);
    blk.job.windows = job_windows(K_W'(k), CODE_W'(code), NUM_LANES);
    blk.job.win_steps = job_win_steps(K_W'(k), CODE_W'(code), NUM_LANES);
    check(int'(blk.job.windows) == m && int'(blk.job.win_steps) == k / (2 * m), $sformatf(
          "K %0d code %0d: the job gets M %0d and W %0d, the rule %0d and %0d",
          k,
          code,
          blk.job.windows,
          blk.job.win_steps,
          m,
          k / (2 * m)
          ));
    blk.job.tag = $urandom;
    blk.job.engine = 2'($urandom_range(0, NUM_ENGINES - 1));
    blk.fail = fail;
    blk.pos = new[k];
    foreach (blk.pos[i]) blk.pos[i] = POS_W'($urandom);
    return blk;
  endfunction

  // Send one block as groups and an end mark
  task automatic send_block(tb_block blk, int groups);
    for (int g = 0; g <= groups; g++) begin
      grp_valid <= 1'b1;
      grp.job <= blk.job;
      grp.end_mark <= (g == groups);
      grp.fail <= (g == groups) && blk.fail;
      for (int j = 0; j < POS_PER_GROUP; j++) begin
        grp.pos[j] <= (g < groups) ? blk.pos[64*g+j] : POS_W'($urandom);
      end
      @(posedge clk);
      while (!grp_ready) @(posedge clk);
      while ($urandom_range(
          0, 9
      ) == 0) begin
        grp_valid <= 1'b0;
        @(posedge clk);
      end
    end
  endtask

  // Check every row against the layout of the specification
  always @(posedge clk) begin
    if (started && (ld_valid & ld_ready) != '0) begin
      if (expected.size() == 0) check(1'b0, "row without a block");
      else begin
        tb_block blk;
        int k;
        int m;
        int n;
        int w;
        int errors;
        blk = expected[0];
        k = int'(blk.job.k);
        m = spec_windows(k, int'(blk.job.code));
        n = k / m;
        w = n / 2;
        errors = 0;
        check(
            ld_valid == NUM_ENGINES'(1 << blk.job.engine) && ld_job.tag == blk.job.tag &&
              int'(ld_row) == row_seen && ld_sop == (row_seen == 0) && ld_eop == (row_seen == w - 1),
            $sformatf("row %0d framing of block tag %08x", row_seen, blk.job.tag));
        for (int j = 0; j < NUM_LANES; j++) begin
          logic [STEP_W-1:0] want;
          logic [STEP_W-1:0] got;
          got  = ld_data[j*STEP_W+:STEP_W];
          want = '0;
          if (j < m) begin
            int v;
            v = 0;
            while ((int'(blk.job.p) * v) % m != j) v++;
            for (int half = 0; half < 2; half++) begin
              logic [POS_W-1:0] natural;
              logic [POS_W-1:0] interleaved;
              natural = blk.pos[j*n+2*row_seen+half];
              interleaved = blk.pos[v*n+2*row_seen+half];
              want[half*POS_W+:POS_W] = {interleaved[17:12], natural[11:0]};
            end
          end
          if (got !== want) errors++;
        end
        check(errors == 0, $sformatf(
              "row %0d data of block K %0d: %0d lanes differ", row_seen, k, errors));
        row_seen++;
        if (row_seen == w) begin
          void'(expected.pop_front());
          row_seen = 0;
          $display("block K %0d %s P %0d to engine %0d: M %0d, %0d rows checked", k,
                   (blk.job.code != '0) ? "duo-binary" : "binary", blk.job.p, blk.job.engine, m, w);
        end
      end
    end
    ld_ready <= hold_engines ? '0 : (NUM_ENGINES'($urandom) | ((($urandom_range(
        0, 99
    ) < ready_percent)) ? '1 : '0));
    cycle_count <= cycle_count + 1;
  end

  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    row_seen = 0;
    ready_percent = 70;
    hold_engines = 1'b0;
    cycle_count = 0;
    grp_valid = 1'b0;
    grp = '0;
    $display("channel loader test, seed %0d", seed);
    repeat (4) @(posedge clk);
    check(grp_ready == 1'b0 && ld_valid == '0, "outputs low during reset");
    rst_n <= 1'b1;
    @(posedge clk);
    started = 1'b1;

    // Duo-binary and binary blocks of one K, the odd multiples of 128 with 16 windows
    $display("duo-binary placement");
    foreach (DUO_SIZES[n]) begin
      for (int code = 1; code >= 0; code--) begin
        tb_block blk;
        blk = make_block(1'b0, DUO_SIZES[n], code);
        expected.push_back(blk);
        send_block(blk, DUO_SIZES[n] / 64);
      end
    end

    $display("random blocks");
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      tb_block blk;
      bit fail;
      fail = ($urandom_range(0, 5) == 0);
      blk  = make_block(fail);
      if (!fail) expected.push_back(blk);
      send_block(blk, fail ? $urandom_range(0, int'(blk.job.k) / 64) : int'(blk.job.k) / 64);
    end
    grp_valid <= 1'b0;
    cycles = 0;
    while (expected.size() != 0 && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end

    // Fill both staging buffers with the engines stalled, then send failed end marks without data
    $display("failed end marks with both staging buffers full");
    hold_engines = 1'b1;
    for (int b = 0; b < 2; b++) begin
      tb_block blk;
      blk = make_block(1'b0);
      expected.push_back(blk);
      send_block(blk, int'(blk.job.k) / 64);
    end
    for (int b = 0; b < 3; b++) begin
      tb_block blk;
      longint  start;
      blk   = make_block(1'b1);
      start = cycle_count;
      send_block(blk, 0);
      check(cycle_count - start <= 12, $sformatf(
            "failed end mark waited %0d cycles for a staging buffer", cycle_count - start));
    end
    grp_valid <= 1'b0;
    hold_engines = 1'b0;
    cycles = 0;
    while (expected.size() != 0 && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    check(expected.size() == 0, $sformatf("%0d blocks not copied", expected.size()));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run after a fixed number of cycles; this is the test's verdict, not a wall-clock limit
  localparam int WATCHDOG_CYCLES = 20_000;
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
