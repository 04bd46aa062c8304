// SISO lane unit test

module alf_lane_tb;
  import alf_pkg::*;
  import alf_model_dpi_pkg::*;

  localparam int MAX_STEPS = 64;
  localparam int NUM_RUNS = 300;
  localparam int RESET_EVERY = 25;
  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_CYCLES = LANE_EXT_LAT + 3;
  localparam int SPREAD_START = 567;
  localparam int MODULO = 2 ** SM_W;
  localparam int IDLE = -1;
  localparam int WARM_STEPS = 8;

  typedef logic [NUM_STATES-1:0][SM_W-1:0] vector_t;

  typedef enum int {
    PATTERN_D1,
    PATTERN_D2,
    PATTERN_SATURATED,
    PATTERN_EXTREME
  } pattern_e;

  // One window with its exact expected metrics
  typedef struct {
    int steps;
    int lu[2*MAX_STEPS];
    int lp[2*MAX_STEPS];
    int ls[2*MAX_STEPS];
    longint alpha[MAX_STEPS+1][NUM_STATES];
    longint beta[MAX_STEPS+1][NUM_STATES];
  } window_t;

  // One cycle of the schedule
  typedef struct {
    int window;
    int fwd_step;
    int bwd_step;
    bit emit;
  } slot_t;

  typedef struct {
    logic signed [1:0][EXT_W-1:0] ext;
    logic [1:0] hd;
  } ext_expect_t;

  logic clk;
  logic rst_n;
  logic [3:0] ext_scale;

  logic fwd_valid;
  logic fwd_first;
  vector_t fwd_init;
  logic signed [1:0][LU_W-1:0] fwd_lu;
  logic signed [1:0][CH_W-1:0] fwd_lp;
  logic signed [1:0][CH_W-1:0] fwd_ls;
  logic fwd_emit;
  vector_t fwd_peer;
  vector_t fwd_metric;
  logic fwd_out_valid;
  logic signed [1:0][EXT_W-1:0] fwd_ext;
  logic [1:0] fwd_hd;

  logic bwd_valid;
  logic bwd_first;
  vector_t bwd_init;
  logic signed [1:0][LU_W-1:0] bwd_lu;
  logic signed [1:0][CH_W-1:0] bwd_lp;
  logic signed [1:0][CH_W-1:0] bwd_ls;
  logic bwd_emit;
  vector_t bwd_peer;
  vector_t bwd_metric;
  logic bwd_out_valid;
  logic signed [1:0][EXT_W-1:0] bwd_ext;
  logic [1:0] bwd_hd;

  alf_siso_lane dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ext_scale    (ext_scale),
      .fwd_valid    (fwd_valid),
      .fwd_first    (fwd_first),
      .fwd_init     (fwd_init),
      .fwd_lu       (fwd_lu),
      .fwd_lp       (fwd_lp),
      .fwd_ls       (fwd_ls),
      .fwd_emit     (fwd_emit),
      .fwd_peer     (fwd_peer),
      .fwd_metric   (fwd_metric),
      .fwd_out_valid(fwd_out_valid),
      .fwd_ext      (fwd_ext),
      .fwd_hd       (fwd_hd),
      .bwd_valid    (bwd_valid),
      .bwd_first    (bwd_first),
      .bwd_init     (bwd_init),
      .bwd_lu       (bwd_lu),
      .bwd_lp       (bwd_lp),
      .bwd_ls       (bwd_ls),
      .bwd_emit     (bwd_emit),
      .bwd_peer     (bwd_peer),
      .bwd_metric   (bwd_metric),
      .bwd_out_valid(bwd_out_valid),
      .bwd_ext      (bwd_ext),
      .bwd_hd       (bwd_hd)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int passed;
  int failed;
  int cycle;
  int seed;

  // Windows of the current run and the metrics the lane showed for them
  window_t windows[int];
  vector_t shown_alpha[int][int];
  vector_t shown_beta[int][int];

  // Outstanding expectations
  slot_t presented[int];
  ext_expect_t fwd_expect[int];
  ext_expect_t bwd_expect[int];
  bit has_output;
  longint fwd_output[NUM_STATES];
  longint bwd_output[NUM_STATES];

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic int pick_sign(int magnitude);
    return (pick(0, 1) == 1) ? magnitude : -magnitude;
  endfunction

  function automatic void record(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // Draw an exact start vector, zero or spread up to the settled bound
  function automatic void make_start(output longint vector[NUM_STATES]);
    longint base;
    int mode;
    int offset;
    mode = pick(0, 3);
    base = longint'(pick(0, MODULO - 1));
    for (int state = 0; state < NUM_STATES; state++) begin
      case (mode)
        0: offset = 0;
        1: offset = pick(0, SPREAD_START);
        2: offset = (state == 0) ? 0 : (state == 7) ? SPREAD_START : pick(0, 1) * SPREAD_START;
        default: offset = pick(0, SPREAD_START / 8);
      endcase
      vector[state] = (mode == 0) ? 0 : base + longint'(offset);
    end
  endfunction

  function automatic vector_t to_modulo(longint vector[NUM_STATES]);
    vector_t result;
    for (int state = 0; state < NUM_STATES; state++) result[state] = SM_W'(vector[state]);
    return result;
  endfunction

  // Compare a modulo vector with an exact one after removing state 0
  function automatic bit same_metric(vector_t shown, longint exact[NUM_STATES]);
    logic [SM_W-1:0] shown_offset;
    logic [SM_W-1:0] exact_offset;
    for (int state = 0; state < NUM_STATES; state++) begin
      shown_offset = shown[state] - shown[0];
      exact_offset = SM_W'(exact[state] - exact[0]);
      if (shown_offset !== exact_offset) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Build a window and run the model recursions over it
  function automatic void make_window(int id, pattern_e pattern, bit warm);
    window_t window;
    longint next[NUM_STATES];
    window.steps = 2 * pick(warm ? WARM_STEPS + 1 : 1, MAX_STEPS / 2);
    for (int k = 0; k < 2 * window.steps; k++) begin
      case (pattern)
        PATTERN_D1: begin
          window.lu[k] = pick(-158, 158);
          window.lp[k] = pick(-31, 31);
          window.ls[k] = pick(-31, 31);
        end
        PATTERN_D2: begin
          window.lu[k] = pick(-127, 127);
          window.lp[k] = pick(-31, 31);
          window.ls[k] = 0;
        end
        PATTERN_SATURATED: begin
          window.lu[k] = (k % 2 == 0) ? 158 : -158;
          window.lp[k] = (k % 2 == 0) ? -31 : 31;
          window.ls[k] = (k % 2 == 0) ? 31 : -31;
        end
        default: begin
          window.lu[k] = pick_sign(158);
          window.lp[k] = pick_sign(31);
          window.ls[k] = pick_sign(31);
        end
      endcase
    end
    make_start(window.alpha[0]);
    make_start(window.beta[window.steps]);
    for (int c = 0; c < window.steps; c++) begin
      alf_dpi_r4_fwd(window.alpha[c], window.lu[2*c], window.lu[2*c+1], window.lp[2*c],
                     window.lp[2*c+1], next);
      window.alpha[c+1] = next;
    end
    for (int t = window.steps - 1; t >= 0; t--) begin
      alf_dpi_r4_bwd(window.beta[t+1], window.lu[2*t], window.lu[2*t+1], window.lp[2*t],
                     window.lp[2*t+1], next);
      window.beta[t] = next;
    end
    windows[id] = window;
  endfunction

  // Expected outputs of one emitted radix-4 step
  function automatic ext_expect_t expect_step(int id, int step, int scale);
    ext_expect_t result;
    longint llr[2];
    alf_dpi_r4_llr(windows[id].alpha[step], windows[id].beta[step+1], windows[id].lu[2*step],
                   windows[id].lu[2*step+1], windows[id].lp[2*step], windows[id].lp[2*step+1], llr);
    for (int i = 0; i < 2; i++) begin
      result.ext[i] = EXT_W
          '(alf_dpi_ext_value(llr[i], windows[id].lu[2*step+i], windows[id].ls[2*step+i], scale));
      result.hd[i] = llr[i] < 0;
    end
    return result;
  endfunction

  // Schedule one window: warm-up steps on both ends if asked, first half, at least one idle
  // cycle, second half. Only the steps between the warm-up ends are emitted.
  function automatic void add_window(ref slot_t slots[$], input int id, input bit gaps,
                                     input bit warm);
    slot_t slot;
    slot_t idle;
    int steps;
    int lead;
    int own;
    steps = windows[id].steps;
    lead  = warm ? WARM_STEPS : 0;
    own   = steps - 2 * lead;
    idle  = '{window: IDLE, fwd_step: 0, bwd_step: 0, emit: 1'b0};
    for (int c = 0; c < lead; c++) begin
      if (c > 0 && gaps && pick(0, 9) == 0) slots.push_back(idle);
      slot = '{window: id, fwd_step: c, bwd_step: steps - 1 - c, emit: 1'b0};
      slots.push_back(slot);
    end
    for (int c = 0; c < own; c++) begin
      if (c == own / 2) begin
        repeat (gaps ? pick(1, 3) : 1) slots.push_back(idle);
      end else if ((c > 0 || warm) && gaps && pick(0, 9) == 0) begin
        slots.push_back(idle);
      end
      slot = '{
          window: id,
          fwd_step: lead + c,
          bwd_step: steps - 1 - lead - c,
          emit: c >= own / 2
      };
      slots.push_back(slot);
    end
  endfunction

  task automatic drive_idle();
    fwd_valid = 1'b0;
    fwd_first = 1'b0;
    fwd_emit  = 1'b0;
    bwd_valid = 1'b0;
    bwd_first = 1'b0;
    bwd_emit  = 1'b0;
    fwd_init  = 'x;
    bwd_init  = 'x;
    fwd_peer  = 'x;
    bwd_peer  = 'x;
    fwd_lu    = 'x;
    fwd_lp    = 'x;
    fwd_ls    = 'x;
    bwd_lu    = 'x;
    bwd_lp    = 'x;
    bwd_ls    = 'x;
  endtask

  // Check what the lane shows in this cycle and keep the metrics as an engine would
  task automatic check_outputs();
    slot_t slot;
    string text;

    // Check the extrinsic outputs
    record(fwd_out_valid === fwd_expect.exists(cycle), $sformatf("fwd_out_valid %b", fwd_out_valid
           ));
    if (fwd_expect.exists(cycle)) begin
      text = $sformatf(
          "fwd ext %0d %0d hd %b, expected %0d %0d hd %b",
          $signed(
              fwd_ext[0]
          ),
          $signed(
              fwd_ext[1]
          ),
          fwd_hd,
          $signed(
              fwd_expect[cycle].ext[0]
          ),
          $signed(
              fwd_expect[cycle].ext[1]
          ),
          fwd_expect[cycle].hd
      );
      record(fwd_ext === fwd_expect[cycle].ext && fwd_hd === fwd_expect[cycle].hd, text);
      fwd_expect.delete(cycle);
    end
    record(bwd_out_valid === bwd_expect.exists(cycle), $sformatf("bwd_out_valid %b", bwd_out_valid
           ));
    if (bwd_expect.exists(cycle)) begin
      text = $sformatf(
          "bwd ext %0d %0d hd %b, expected %0d %0d hd %b",
          $signed(
              bwd_ext[0]
          ),
          $signed(
              bwd_ext[1]
          ),
          bwd_hd,
          $signed(
              bwd_expect[cycle].ext[0]
          ),
          $signed(
              bwd_expect[cycle].ext[1]
          ),
          bwd_expect[cycle].hd
      );
      record(bwd_ext === bwd_expect[cycle].ext && bwd_hd === bwd_expect[cycle].hd, text);
      bwd_expect.delete(cycle);
    end

    // Check the start metrics of the step presented two cycles ago
    if (presented.exists(cycle - LANE_MET_LAT)) begin
      slot = presented[cycle-LANE_MET_LAT];
      presented.delete(cycle - LANE_MET_LAT);
      record(same_metric(fwd_metric, windows[slot.window].alpha[slot.fwd_step]), $sformatf(
             "fwd_metric of window %0d step %0d", slot.window, slot.fwd_step));
      record(same_metric(bwd_metric, windows[slot.window].beta[slot.bwd_step+1]), $sformatf(
             "bwd_metric of window %0d step %0d", slot.window, slot.bwd_step));
      shown_alpha[slot.window][slot.fwd_step] = fwd_metric;
      shown_beta[slot.window][slot.bwd_step+1] = bwd_metric;
      fwd_output = windows[slot.window].alpha[slot.fwd_step+1];
      bwd_output = windows[slot.window].beta[slot.bwd_step];
      has_output = 1'b1;
    end else if (has_output) begin
      // Check the held results of the last step
      record(same_metric(fwd_metric, fwd_output), "fwd_metric held result");
      record(same_metric(bwd_metric, bwd_output), "bwd_metric held result");
    end
  endtask

  // Present one slot in this cycle
  task automatic drive_slot(slot_t slot, int scale);
    int id;
    int f;
    int b;
    bit first;
    id = slot.window;
    f = slot.fwd_step;
    b = slot.bwd_step;
    first = f == 0;
    fwd_valid = 1'b1;
    bwd_valid = 1'b1;
    fwd_first = first;
    bwd_first = first;
    fwd_init = first ? to_modulo(windows[id].alpha[0]) : 'x;
    bwd_init = first ? to_modulo(windows[id].beta[windows[id].steps]) : 'x;
    for (int i = 0; i < 2; i++) begin
      fwd_lu[i] = LU_W'(windows[id].lu[2*f+i]);
      fwd_lp[i] = CH_W'(windows[id].lp[2*f+i]);
      fwd_ls[i] = CH_W'(windows[id].ls[2*f+i]);
      bwd_lu[i] = LU_W'(windows[id].lu[2*b+i]);
      bwd_lp[i] = CH_W'(windows[id].lp[2*b+i]);
      bwd_ls[i] = CH_W'(windows[id].ls[2*b+i]);
    end
    fwd_emit = slot.emit;
    bwd_emit = slot.emit;
    fwd_peer = 'x;
    bwd_peer = 'x;
    if (slot.emit) begin
      // Hand back the metrics recorded in the first half
      if (!shown_beta[id].exists(f + 1) || !shown_alpha[id].exists(b)) begin
        $display("FAIL cycle %0d: peer metric not yet shown", cycle);
        failed++;
      end else begin
        fwd_peer = shown_beta[id][f+1];
        bwd_peer = shown_alpha[id][b];
      end
      fwd_expect[cycle+LANE_EXT_LAT] = expect_step(id, f, scale);
      bwd_expect[cycle+LANE_EXT_LAT] = expect_step(id, b, scale);
    end
    presented[cycle] = slot;
  endtask

  // Advance one clock; the testbench samples and drives at the falling edge
  task automatic next_cycle();
    @(posedge clk);
    cycle++;
    @(negedge clk);
  endtask

  task automatic drain(int cycles);
    drive_idle();
    repeat (cycles) begin
      check_outputs();
      next_cycle();
    end
  endtask

  // Reset in mid-traffic; nothing presented before it may come out after it
  task automatic apply_reset();
    drive_idle();
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      next_cycle();
      record(!fwd_out_valid && !bwd_out_valid, "out_valid during reset");
    end
    rst_n = 1'b1;
    presented.delete();
    fwd_expect.delete();
    bwd_expect.delete();
    has_output = 1'b0;
  endtask

  // Run a schedule; a reset cuts it short at slot abort_at
  task automatic run_slots(slot_t slots[$], int scale, int abort_at);
    foreach (slots[index]) begin
      if (index == abort_at) begin
        apply_reset();
        return;
      end
      check_outputs();
      if (slots[index].window == IDLE) drive_idle();
      else drive_slot(slots[index], scale);
      next_cycle();
    end
  endtask

  initial begin
    slot_t slots[$];
    pattern_e pattern;
    int scale;
    int windows_in_run;
    int abort_at;
    int window_total;
    int warm_total;
    bit gaps;
    bit warm;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    window_total = 0;
    warm_total = 0;
    has_output = 1'b0;
    ext_scale = 4'd0;
    drive_idle();

    // Start with a reset edge so that every flop resets before the first clock
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    next_cycle();
    $display("lane test: %0d runs, seed %0d", NUM_RUNS, seed);

    for (int run = 0; run < NUM_RUNS; run++) begin
      // Build a run of back-to-back windows sharing one scale
      slots.delete();
      windows.delete();
      shown_alpha.delete();
      shown_beta.delete();
      scale = pick(0, 15);
      ext_scale = 4'(scale);
      windows_in_run = pick(1, 3);
      gaps = pick(0, 1) == 1;
      for (int w = 0; w < windows_in_run; w++) begin
        case (pick(
            0, 9
        ))
          0, 1, 2, 3: pattern = PATTERN_D1;
          4, 5, 6: pattern = PATTERN_D2;
          7, 8: pattern = PATTERN_SATURATED;
          default: pattern = PATTERN_EXTREME;
        endcase
        warm = pick(0, 1) == 1;
        warm_total += int'(warm);
        make_window(w, pattern, warm);
        add_window(slots, w, gaps, warm);
      end
      window_total += windows_in_run;

      // Play it, sometimes with a reset in the middle
      abort_at = (run % RESET_EVERY == RESET_EVERY - 1) ? pick(1, slots.size() - 1) : -1;
      run_slots(slots, scale, abort_at);
      if (abort_at < 0) drain(DRAIN_CYCLES);
      if (run % 50 == 49) begin
        $display("run %0d of %0d: %0d windows, %0d with warm-up, %0d passed, %0d failed", run + 1,
                 NUM_RUNS, window_total, warm_total, passed, failed);
      end
    end

    drain(DRAIN_CYCLES);
    record(fwd_expect.size() == 0 && bwd_expect.size() == 0, "outputs still expected at the end");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run after a fixed number of cycles; this is the test's verdict, not a wall-clock limit
  localparam int WATCHDOG_CYCLES = 100_000;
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
