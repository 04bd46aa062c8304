// Rate recovery job plan

module alf_rr_plan
  import alf_pkg::*;
  import alf_front_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic         [K_W-1:0] in_k,
    input  alf_rate_t              in_rate,
    input  logic         [    7:0] in_scale,
    output logic                   out_valid,
    output alf_rr_plan_t           out_plan
);

  localparam int RECIP_SHIFT = 20;
  localparam int RECIP_W = RECIP_SHIFT + 1;
  localparam int KB_W = K_W - 7;
  localparam int QK_W = K_W;
  localparam int REP_RANK_W = RANK_W + 2;

  typedef logic [PERIOD_MAX:0][RECIP_W-1:0] recip_table_t;
  typedef logic [3*PERIOD_MAX:0][RANK_W:0] beat_table_t;

  // Build ceil(2^20 / T), exact for floor(K / T) with K a multiple of 128
  function automatic recip_table_t make_recip();
    recip_table_t table_out;
    table_out[0] = '0;
    for (int t = 1; t <= PERIOD_MAX; t++) begin
      table_out[t] = RECIP_W'(((1 << RECIP_SHIFT) + t - 1) / t);
    end
    return table_out;
  endfunction

  // Build whole periods and remainder of one 64-LLR beat per LLRs per period
  function automatic beat_table_t make_beat_periods(bit remainder);
    beat_table_t table_out;
    table_out[0] = '0;
    for (int c = 1; c <= 3 * PERIOD_MAX; c++) begin
      table_out[c] = remainder ? (RANK_W + 1)'(LLR_PER_BEAT % c) : (RANK_W + 1)'(LLR_PER_BEAT / c);
    end
    return table_out;
  endfunction

  localparam recip_table_t RECIP = make_recip();
  localparam beat_table_t BEAT_PERIODS = make_beat_periods(1'b0);
  localparam beat_table_t BEAT_REM = make_beat_periods(1'b1);

  // Stage 1: job fields
  logic                                    s1_valid;
  logic [             1:0]                 s1_rep;
  logic [             4:0]                 s1_period;
  logic [  PERIOD_MAX-1:0]                 s1_data_mask;
  logic [  PERIOD_MAX-1:0]                 s1_parity_mask;
  logic [         K_W-1:0]                 s1_k;
  logic [             7:0]                 s1_scale;

  // Stage 2: counts and K / T
  logic                                    s2_valid;
  logic [             4:0]                 s2_period;
  logic [  PERIOD_MAX-1:0][           1:0] s2_counts;
  logic [  PERIOD_MAX-1:0][           3:0] s2_rep_counts;
  logic [             1:0]                 s2_rep;
  logic [        QK_W-1:0]                 s2_qk;
  logic [         K_W-1:0]                 s2_k;
  logic [             7:0]                 s2_scale;

  // Stage 3: prefix sums and remainders
  logic                                    s3_valid;
  logic [             4:0]                 s3_period;
  logic [  PERIOD_MAX-1:0][           1:0] s3_counts;
  logic [    PERIOD_MAX:0][    RANK_W-1:0] s3_psum;
  logic [    PERIOD_MAX:0][REP_RANK_W-1:0] s3_rep_psum;
  logic [             1:0]                 s3_rep;
  logic [        QK_W-1:0]                 s3_qk;
  logic [             4:0]                 s3_rk;
  logic [        RANK_W:0]                 s3_beat_periods;
  logic [      RANK_W-1:0]                 s3_beat_rem;
  logic [             7:0]                 s3_scale;

  logic [  PERIOD_MAX-1:0][           1:0] counts_c;
  logic [  PERIOD_MAX-1:0][           3:0] rep_counts_c;
  logic [    PERIOD_MAX:0][REP_RANK_W-1:0] rep_psum_c;
  logic [KB_W+RECIP_W-1:0]                 qk_product;
  logic [    PERIOD_MAX:0][    RANK_W-1:0] psum_c;
  logic [         K_W-1:0]                 period_times_qk;
  logic [    TX_LEN_W-1:0]                 tx_len_c;
  logic [  PERIOD_MAX-1:0][    RANK_W-1:0] psum_forced;

  // Count kept values per phase, 1 for s, 2 for p1 and p2, 3 for all three, and LLRs per phase
  always_comb begin
    for (int j = 0; j < PERIOD_MAX; j++) begin
      counts_c[j] = (5'(j) < s1_period) ? {s1_parity_mask[j], s1_data_mask[j]} : 2'd0;
      rep_counts_c[j] = 4'(counts_c[j]) * (4'(s1_rep) + 4'd1);
    end
    qk_product = (KB_W + RECIP_W)'(s1_k[K_W-1:7]) * (KB_W + RECIP_W)'(RECIP[s1_period]);
  end

  // Prefix sums over the phases of the period, in values and in LLRs
  always_comb begin
    logic [RANK_W-1:0] running;
    logic [REP_RANK_W-1:0] rep_running;
    running = '0;
    rep_running = '0;
    for (int j = 0; j < PERIOD_MAX; j++) begin
      psum_c[j] = running;
      rep_psum_c[j] = rep_running;
      running = running + RANK_W'(s2_counts[j]);
      rep_running = rep_running + REP_RANK_W'(s2_rep_counts[j]);
    end
    psum_c[PERIOD_MAX] = running;
    rep_psum_c[PERIOD_MAX] = rep_running;
    period_times_qk = K_W'(s2_period) * s2_qk;
  end

  // Transmitted length in LLRs and forced prefix sums
  always_comb begin
    tx_len_c = TX_LEN_W'(s3_qk) * TX_LEN_W'(s3_rep_psum[PERIOD_MAX]) +
               TX_LEN_W'(s3_rep_psum[s3_rk[3:0]]);
    for (int j = 0; j < PERIOD_MAX; j++) begin
      psum_forced[j] = (5'(j) < s3_period) ? s3_psum[j] : {RANK_W{1'b1}};
    end
  end

  // Advance the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      s3_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      s1_valid  <= in_valid;
      s2_valid  <= s1_valid;
      s3_valid  <= s2_valid;
      out_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_rep              <= in_rate.rep_code;
    s1_period           <= in_rate.period;
    s1_data_mask        <= in_rate.data_mask;
    s1_parity_mask      <= in_rate.parity_mask;
    s1_k                <= in_k;
    s1_scale            <= in_scale;

    s2_period           <= s1_period;
    s2_counts           <= counts_c;
    s2_rep_counts       <= rep_counts_c;
    s2_rep              <= s1_rep;
    s2_qk               <= QK_W'(qk_product >> (RECIP_SHIFT - 7));
    s2_k                <= s1_k;
    s2_scale            <= s1_scale;

    s3_period           <= s2_period;
    s3_counts           <= s2_counts;
    s3_psum             <= psum_c;
    s3_rep_psum         <= rep_psum_c;
    s3_rep              <= s2_rep;
    s3_qk               <= s2_qk;
    s3_rk               <= 5'(s2_k - period_times_qk);
    s3_beat_periods     <= BEAT_PERIODS[psum_c[PERIOD_MAX]];
    s3_beat_rem         <= RANK_W'(BEAT_REM[psum_c[PERIOD_MAX]]);
    s3_scale            <= s2_scale;

    out_plan.rep_code   <= s3_rep;
    out_plan.llr_scale  <= s3_scale;
    out_plan.period     <= s3_period;
    out_plan.counts     <= s3_counts;
    out_plan.psum       <= psum_forced;
    out_plan.per_period <= s3_psum[PERIOD_MAX];
    out_plan.step_rem   <= s3_beat_rem;
    out_plan.step_pos   <= STEP_POS_W'(s3_period) * STEP_POS_W'(s3_beat_periods);
    out_plan.tx_len     <= tx_len_c;
  end

`ifndef SYNTHESIS
  a_period_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s1_valid |-> s1_period >= 5'd1 && s1_period <= 5'(PERIOD_MAX));
  a_phase_kept :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> s2_counts[0] != 2'd0);
  a_remainder_range :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> s3_rk < s3_period);
`endif

endmodule
