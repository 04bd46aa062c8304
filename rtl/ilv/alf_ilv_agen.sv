// Interleaver address generator

module alf_ilv_agen
  import alf_pkg::*;
#(
    parameter int NUM_LANES = 32,
    parameter int K_MAX = 8192,
    localparam int ROW_W = $clog2(K_MAX / NUM_LANES / 4),
    localparam int WIN_W = $clog2(NUM_LANES + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            setup_start,
    input  logic [      K_W-1:0]            k,
    input  logic [      P_W-1:0]            p,
    input  logic [          3:0][  P_W-1:0] s,
    input  logic [   CODE_W-1:0]            code,
    input  logic [JOB_WIN_W-1:0]            num_windows,
    input  logic [      K_W-1:0]            win_steps,
    output logic                            setup_done,
    output logic [    WIN_W-1:0]            windows,
    output logic [      K_W-1:0]            win_len,
    output logic [    WIN_W-1:0]            p_mod_m,
    input  logic                            hi_start,
    input  logic                            hi_d2,
    input  logic                            adv,
    output logic                            addr_valid,
    output logic [          3:0][      1:0] addr_cls,
    output logic [          3:0][ROW_W-1:0] addr_row,
    output logic [          3:0][WIN_W-1:0] addr_rot,
    output logic                            collision
);

  localparam int NUM_PORTS = 4;
  localparam int LANE_BITS = $clog2(NUM_LANES);
  localparam int OFF_W = ROW_W + 2;
  localparam int VAL_W = K_W + 2;
  localparam int MOD_W = P_W + WIN_W;
  localparam int STEP_BITS = $clog2(P_W);
  localparam int SMALL_LEN = 32;
  localparam int WARM_LEN = 16;
  localparam int WARM_STEPS = WARM_LEN / 2;
  localparam int WARM_W = VAL_W + 2;
  localparam int REDUCE_STEPS = 4;

  // Setup values, each reduced modulo K and then split into (window, offset)
  localparam int V_FWD_EVEN = 0;
  localparam int V_FWD_ODD = 1;
  localparam int V_BWD_EVEN = 2;
  localparam int V_BWD_ODD = 3;
  localparam int V_DELTA_02 = 4;
  localparam int V_DELTA_13 = 5;
  localparam int V_DELTA_20 = 6;
  localparam int V_DELTA_31 = 7;
  localparam int NUM_VALUES = 8;

  typedef logic [VAL_W-1:0] value_t;

  typedef struct packed {
    logic [WIN_W-1:0] win;
    logic [OFF_W-1:0] off;
  } pos_t;

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_REDUCE,
    SETUP_DIFF,
    SETUP_DELTA,
    SETUP_DIVIDE,
    SETUP_SHIFT
  } setup_state_e;

  // Subtract modulo K, both operands below K
  function automatic value_t sub_mod(value_t a, value_t b, value_t modulus);
    return (a >= b) ? a - b : a + modulus - b;
  endfunction

  // Add modulo K, both operands below K
  function automatic value_t add_mod(value_t a, value_t b, value_t modulus);
    value_t sum;
    sum = a + b;
    return (sum >= modulus) ? sum - modulus : sum;
  endfunction

  // Step a position forward by a delta in (window, offset) form
  function automatic pos_t pos_add(pos_t a, pos_t d, logic [WIN_W-1:0] m, logic [OFF_W:0] n);
    logic [OFF_W:0] off_sum;
    logic [OFF_W-1:0] off_wrap;
    logic carry;
    logic [WIN_W:0] win_sum;
    logic [WIN_W:0] win_sum_inc;
    logic [WIN_W-1:0] win_next;
    logic [WIN_W-1:0] win_next_inc;
    pos_t result;
    off_sum = {1'b0, a.off} + {1'b0, d.off};
    off_wrap = OFF_W'(off_sum - n);
    carry = (off_sum >= n);
    win_sum = {1'b0, a.win} + {1'b0, d.win};
    win_sum_inc = win_sum + 1'b1;
    win_next = (win_sum >= {1'b0, m}) ? WIN_W'(win_sum - {1'b0, m}) : WIN_W'(win_sum);
    win_next_inc = (win_sum_inc >= {1'b0, m}) ? WIN_W'(win_sum_inc - {1'b0, m}) : WIN_W'(win_sum_inc);
    result.off = carry ? off_wrap : OFF_W'(off_sum);
    result.win = carry ? win_next_inc : win_next;
    return result;
  endfunction

  // Step a position backward by a delta in (window, offset) form
  function automatic pos_t pos_sub(pos_t a, pos_t d, logic [WIN_W-1:0] m, logic [OFF_W:0] n);
    logic [OFF_W:0] off_diff;
    logic [OFF_W-1:0] off_wrap;
    logic borrow;
    logic [WIN_W:0] win_diff;
    logic [WIN_W:0] win_diff_dec;
    logic [WIN_W-1:0] win_next;
    logic [WIN_W-1:0] win_next_dec;
    pos_t result;
    off_diff = {1'b0, a.off} - {1'b0, d.off};
    off_wrap = OFF_W'(off_diff + n);
    borrow = (a.off < d.off);
    win_diff = {1'b0, a.win} - {1'b0, d.win};
    win_diff_dec = win_diff - 1'b1;
    win_next = (a.win >= d.win) ? WIN_W'(win_diff) : WIN_W'(win_diff + {1'b0, m});
    win_next_dec = (a.win > d.win) ? WIN_W'(win_diff_dec) : WIN_W'(win_diff_dec + {1'b0, m});
    result.off = borrow ? off_wrap : OFF_W'(off_diff);
    result.win = borrow ? win_next_dec : win_next;
    return result;
  endfunction

  // Setup registers
  setup_state_e setup_state;
  logic [1:0] reduce_count;
  logic [STEP_BITS-1:0] divide_bit;
  value_t k_value;
  value_t [NUM_VALUES-1:0] value;
  logic [WARM_W-1:0] warm_shift;
  logic [NUM_VALUES-1:0][WIN_W-1:0] quotient;
  logic [MOD_W-1:0] p_rem;
  logic [WIN_W-1:0] m_reg;
  logic [K_W-1:0] n_reg;

  // Run the setup sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_state  <= SETUP_IDLE;
      setup_done   <= 1'b0;
      reduce_count <= '0;
      divide_bit   <= '0;
    end else if (setup_start) begin
      setup_state  <= SETUP_REDUCE;
      setup_done   <= 1'b0;
      reduce_count <= 2'(REDUCE_STEPS - 1);
    end else begin
      case (setup_state)
        SETUP_REDUCE: begin
          reduce_count <= reduce_count - 1'b1;
          if (reduce_count == 2'd0) setup_state <= SETUP_DIFF;
        end
        SETUP_DIFF: setup_state <= SETUP_DELTA;
        SETUP_DELTA: begin
          setup_state <= SETUP_DIVIDE;
          divide_bit  <= STEP_BITS'(P_W - 1);
        end
        SETUP_DIVIDE: begin
          divide_bit <= divide_bit - 1'b1;
          if (divide_bit == '0) setup_state <= SETUP_SHIFT;
        end
        SETUP_SHIFT: begin
          setup_state <= SETUP_IDLE;
          setup_done  <= 1'b1;
        end
        default: setup_state <= SETUP_IDLE;
      endcase
    end
  end

  // Values to load, binary and duo-binary
  value_t [NUM_VALUES-1:0] load_binary;
  value_t [NUM_VALUES-1:0] load_duo;
  value_t p_twice;
  value_t [3:0] s_twice;

  always_comb begin
    p_twice = value_t'(p) << 1;
    for (int l = 0; l < 4; l++) s_twice[l] = value_t'(s[l]) << 1;

    load_binary[V_FWD_EVEN] = value_t'(s[0]);
    load_binary[V_FWD_ODD] = value_t'(p) + value_t'(s[1]);
    load_binary[V_BWD_EVEN] = p_twice + value_t'(s[2]);
    load_binary[V_BWD_ODD] = p_twice + value_t'(p) + value_t'(s[3]);
    load_binary[V_DELTA_02] = '0;
    load_binary[V_DELTA_13] = '0;
    load_binary[V_DELTA_20] = value_t'(p) << 2;
    load_binary[V_DELTA_31] = value_t'(p) << 2;

    // A duo-binary tracker holds twice its couple position, the offset of the couple's A half,
    // and the B tracker runs one above it. The delta slots take 2(pi(x+1) - pi(x)) for x mod 4
    // = 0 to 3, complete, and the backward starts take 2S(3) - 2P, to which the warm-up shift is
    // added as in binary mode. K is added where a term is taken away, and with P and S below K/2
    // every value stays below 3K.
    load_duo[V_FWD_EVEN] = s_twice[0];
    load_duo[V_FWD_ODD] = s_twice[0] | value_t'(1);
    load_duo[V_BWD_EVEN] = value_t'(k) + s_twice[3] - p_twice;
    load_duo[V_BWD_ODD] = (value_t'(k) + s_twice[3] - p_twice) | value_t'(1);
    for (int l = 0; l < 4; l++) begin
      load_duo[V_DELTA_02+l] = value_t'(k) + p_twice + s_twice[(l+1)%4] - s_twice[l];
    end
  end

  // Compute the setup values
  logic duo_mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_value <= '0;
      m_reg <= '0;
      n_reg <= '0;
      p_rem <= '0;
      duo_mode <= 1'b0;
      value <= '0;
      warm_shift <= '0;
      quotient <= '0;
    end else if (setup_start) begin
      k_value <= value_t'(k);
      m_reg <= WIN_W'(num_windows);
      n_reg <= win_steps << 1;
      p_rem <= MOD_W'(p);
      duo_mode <= (code == CODE_DUO);
      value <= (code == CODE_DUO) ? load_duo : load_binary;
      warm_shift <= WARM_W'(p) << $clog2(WARM_LEN);
      quotient <= '0;
    end else begin
      case (setup_state)

        // Reduce below K, each value starts below 4K and the warm-up shift 16P below 16K
        SETUP_REDUCE: begin
          for (int i = 0; i < NUM_VALUES; i++) begin
            if (value[i] >= k_value) value[i] <= value[i] - k_value;
          end
          if (warm_shift >= (WARM_W'(k_value) << reduce_count)) begin
            warm_shift <= warm_shift - (WARM_W'(k_value) << reduce_count);
          end
        end

        // Form pi(-16) and pi(-15), and in binary mode pi(2) - pi(0), pi(3) - pi(1), pi(-2)
        // and pi(-1)
        SETUP_DIFF: begin
          value[V_FWD_EVEN] <= sub_mod(value[V_FWD_EVEN], value_t'(warm_shift), k_value);
          value[V_FWD_ODD]  <= sub_mod(value[V_FWD_ODD], value_t'(warm_shift), k_value);
          if (!duo_mode) begin
            value[V_DELTA_02] <= sub_mod(value[V_BWD_EVEN], value[V_FWD_EVEN], k_value);
            value[V_DELTA_13] <= sub_mod(value[V_BWD_ODD], value[V_FWD_ODD], k_value);
            value[V_BWD_EVEN] <= sub_mod(value[V_BWD_EVEN], value[V_DELTA_20], k_value);
            value[V_BWD_ODD]  <= sub_mod(value[V_BWD_ODD], value[V_DELTA_31], k_value);
          end
        end

        // Form pi(14) and pi(15), and in binary mode the deltas that complete 4P
        SETUP_DELTA: begin
          value[V_BWD_EVEN] <= add_mod(value[V_BWD_EVEN], value_t'(warm_shift), k_value);
          value[V_BWD_ODD]  <= add_mod(value[V_BWD_ODD], value_t'(warm_shift), k_value);
          if (!duo_mode) begin
            value[V_DELTA_20] <= sub_mod(value[V_DELTA_20], value[V_DELTA_02], k_value);
            value[V_DELTA_31] <= sub_mod(value[V_DELTA_31], value[V_DELTA_13], k_value);
          end
        end

        // Divide by N for the window and by M for P mod M, one quotient bit per cycle
        SETUP_DIVIDE: begin
          if (32'(divide_bit) < LANE_BITS) begin
            for (int i = 0; i < NUM_VALUES; i++) begin
              if (value[i] >= (value_t'(n_reg) << divide_bit)) begin
                value[i] <= value[i] - (value_t'(n_reg) << divide_bit);
                quotient[i] <= quotient[i] | (WIN_W'(1) << divide_bit);
              end
            end
          end
          if (p_rem >= (MOD_W'(m_reg) << divide_bit)) begin
            p_rem <= p_rem - (MOD_W'(m_reg) << divide_bit);
          end
        end

        // Move the backward starts by N windows' worth of P, which is P mod M windows, to pi(N+14)
        // and pi(N+15)
        SETUP_SHIFT: begin
          for (int i = V_BWD_EVEN; i <= V_BWD_ODD; i++) begin
            if ({1'b0, quotient[i]} + {1'b0, p_rem[WIN_W-1:0]} >= {1'b0, m_reg}) begin
              quotient[i] <= quotient[i] + p_rem[WIN_W-1:0] - m_reg;
            end else begin
              quotient[i] <= quotient[i] + p_rem[WIN_W-1:0];
            end
          end
        end

        default: ;
      endcase
    end
  end

  assign windows = m_reg;
  assign win_len = n_reg;
  assign p_mod_m = p_rem[WIN_W-1:0];

  // Setup results as positions
  pos_t [NUM_PORTS-1:0] start_d2;
  pos_t [NUM_PORTS-1:0] start_d1;
  pos_t delta_d1;
  pos_t [3:0] delta;
  logic [OFF_W:0] n_short;
  logic [WIN_W-1:0] last_win;

  assign n_short  = (OFF_W + 1)'(n_reg);
  assign last_win = m_reg - WIN_W'(1);

  always_comb begin
    for (int t = 0; t < NUM_PORTS; t++) begin
      start_d2[t].win = quotient[t];
      start_d2[t].off = OFF_W'(value[t]);
    end
    start_d1[0] = '{win: last_win, off: OFF_W'(n_short - (OFF_W + 1)'(WARM_LEN))};
    start_d1[1] = '{win: last_win, off: OFF_W'(n_short - (OFF_W + 1)'(WARM_LEN - 1))};
    start_d1[2] = '{win: WIN_W'(1), off: OFF_W'(WARM_LEN - 2)};
    start_d1[3] = '{win: WIN_W'(1), off: OFF_W'(WARM_LEN - 1)};
    delta_d1 = '{win: '0, off: OFF_W'(2)};
    for (int l = 0; l < 4; l++) begin
      delta[l] = '{win: quotient[V_DELTA_02+l], off: OFF_W'(value[V_DELTA_02+l])};
    end
  end

  // Trackers: forward even, forward odd, backward even, backward odd
  pos_t [NUM_PORTS-1:0] tracker;
  pos_t [NUM_PORTS-1:0] step;
  pos_t [NUM_PORTS-1:0] step_next;
  logic d2_mode;
  logic [1:0] phase;
  logic [1:0] phase_next;
  logic step_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_valid <= 1'b0;
      d2_mode <= 1'b0;
      phase <= '0;
    end else begin
      addr_valid <= adv;
      if (adv) begin
        if (hi_start) d2_mode <= hi_d2;
        phase <= phase_next;
      end
    end
  end

  // Pick the step of every tracker for the next advance, so the tracker adders start from
  // registers. A binary tracker alternates between two deltas of its own. A duo-binary pair moves
  // one couple per advance through the four deltas in turn, and the backward pair starts at
  // pi(W+7) - pi(W+6) and runs through them the other way.
  assign phase_next = hi_start ? 2'd0 : phase + 2'd1;
  assign step_d2 = hi_start ? hi_d2 : d2_mode;

  always_comb begin
    step_next = {NUM_PORTS{delta_d1}};
    if (step_d2 && duo_mode) begin
      step_next[0] = delta[phase_next];
      step_next[1] = delta[phase_next];
      step_next[2] = delta[2'd2-phase_next];
      step_next[3] = delta[2'd2-phase_next];
    end else if (step_d2) begin
      step_next[0] = delta[{phase_next[0], 1'b0}];
      step_next[1] = delta[{phase_next[0], 1'b1}];
      step_next[2] = delta[{phase_next[0], 1'b0}];
      step_next[3] = delta[{phase_next[0], 1'b1}];
    end
  end

  // Step every tracker by its registered step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker <= '0;
      step <= '0;
    end else if (adv) begin
      step <= step_next;
      if (hi_start) begin
        tracker <= hi_d2 ? start_d2 : start_d1;
      end else begin
        tracker[0] <= pos_add(tracker[0], step[0], m_reg, n_short);
        tracker[1] <= pos_add(tracker[1], step[1], m_reg, n_short);
        tracker[2] <= pos_sub(tracker[2], step[2], m_reg, n_short);
        tracker[3] <= pos_sub(tracker[3], step[3], m_reg, n_short);
      end
    end
  end

  // Split the positions into class, row and rotation
  always_comb begin
    for (int t = 0; t < NUM_PORTS; t++) begin
      addr_cls[t] = tracker[t].off[1:0];
      addr_row[t] = tracker[t].off[OFF_W-1:2];
      addr_rot[t] = tracker[t].win;
    end
  end

  // Flag two ports on one class
  always_comb begin
    collision = 1'b0;
    for (int a = 0; a < NUM_PORTS; a++) begin
      for (int b = a + 1; b < NUM_PORTS; b++) begin
        if (addr_cls[a] == addr_cls[b]) collision = addr_valid && d2_mode;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert ((1 << LANE_BITS) == NUM_LANES && K_MAX >= SMALL_LEN * NUM_LANES && K_MAX <= (1 << (K_W - 1)))
    else $fatal(1, "alf_ilv_agen: unsupported NUM_LANES %0d or K_MAX %0d", NUM_LANES, K_MAX);
  end

  a_setup_bound :
  assert property (@(posedge clk) disable iff (!rst_n) setup_start ##1 !setup_start [* 63] |-> setup_done)
  else $error("alf_ilv_agen: setup not done within 64 cycles");

  a_setup_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_start |-> (k >= K_W'(K_MIN) && k <= K_W'(K_MAX) && k[6:0] == '0 && value_t'(p) < value_t'(k)))
  else $error("alf_ilv_agen: bad setup, K %0d P %0d", k, p);

  logic [JOB_WIN_W-1:0] context_windows;
  logic [K_W-1:0] context_steps;

  assign context_windows = job_windows(k, code, NUM_LANES);
  assign context_steps   = job_win_steps(k, code, NUM_LANES);

  a_setup_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_start |-> (code inside {CODE_BINARY, CODE_DUO} && num_windows == context_windows &&
      win_steps == context_steps))
  else $error("alf_ilv_agen: CODE %0d, M %0d, W %0d at K %0d", code, num_windows, win_steps, k);

  a_setup_duo_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_start && code == CODE_DUO |-> (value_t'(p) << 1) < value_t'(k) &&
      (value_t'(s[0]) << 1) < value_t'(k) && (value_t'(s[1]) << 1) < value_t'(k) &&
      (value_t'(s[2]) << 1) < value_t'(k) && (value_t'(s[3]) << 1) < value_t'(k))
  else $error("alf_ilv_agen: duo-binary P or S not below K/2");

  a_hi_start_with_adv :
  assert property (@(posedge clk) disable iff (!rst_n) hi_start |-> adv)
  else $error("alf_ilv_agen: hi_start without adv");

  a_adv_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) adv |-> setup_done)
  else $error("alf_ilv_agen: adv before setup is done");

  // Steps of the half-iteration so far, and whether the last address set is a warm-up one
  logic [K_W-1:0] adv_count;
  logic addr_warm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) adv_count <= '0;
    else if (adv) adv_count <= hi_start ? K_W'(1) : adv_count + K_W'(1);
  end

  assign addr_warm = (adv_count <= K_W'(WARM_STEPS));

  for (genvar t = 0; t < NUM_PORTS; t++) begin : g_port_check
    a_rot_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      addr_valid |-> (addr_rot[t] < windows && (OFF_W + 1)'(tracker[t].off) < n_short))
    else $error("alf_ilv_agen: port %0d address outside the block", t);

    a_d1_rot_neighbour :
    assert property (@(posedge clk) disable iff (!rst_n)
      addr_valid && !d2_mode |-> addr_rot[t] == (!addr_warm ? WIN_W'(0) : (t < 2) ? last_win : WIN_W'(1)))
    else $error("alf_ilv_agen: port %0d rotation %0d in D1", t, addr_rot[t]);
  end

  // A couple, and a pair of D1 offsets, takes one row and rotation in two neighbouring classes
  for (genvar t = 0; t < NUM_PORTS; t += 2) begin : g_pair_check
    a_couple_halves :
    assert property (@(posedge clk) disable iff (!rst_n)
      addr_valid && (duo_mode || !d2_mode) |->
        (addr_rot[t+1] == addr_rot[t] && addr_row[t+1] == addr_row[t] && !addr_cls[t][0] &&
         addr_cls[t+1] == (addr_cls[t] | 2'd1)))
    else $error("alf_ilv_agen: ports %0d and %0d split a couple", t, t + 1);
  end

  a_half_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    (adv && !hi_start) |-> (32'(adv_count) < 32'(n_reg) / 2 + WARM_STEPS))
  else $error("alf_ilv_agen: more than W + %0d steps in a half-iteration", WARM_STEPS);

  a_d1_track_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_valid && !d2_mode |->
      (32'(tracker[0].off) == (32'(adv_count) * 2 + 32'(n_reg) - WARM_LEN - 2) % 32'(n_reg) &&
       32'(tracker[3].off) == (32'(n_reg) + WARM_LEN + 1 - 32'(adv_count) * 2) % 32'(n_reg)))
  else $error("alf_ilv_agen: D1 trackers off their offsets after %0d steps", adv_count);

  a_collision_d2 :
  assert property (@(posedge clk) disable iff (!rst_n) collision |-> addr_valid && d2_mode);
`endif

endmodule
