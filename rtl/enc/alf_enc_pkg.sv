// Encoder definitions and trellis constants

package alf_enc_pkg;
  import alf_pkg::*;

  localparam int ENC_STEPS = 32;
  localparam int ENC_BANKS = 32;
  localparam int BANK_SEL_W = $clog2(ENC_BANKS);
  localparam int NUM_BUFS = 3;
  localparam int BUF_W = 2;
  localparam int CPL_DEPTH = 8;
  localparam int CPL_IDX_W = $clog2(CPL_DEPTH);
  localparam int ROW_W = 8;
  localparam int CHUNK_W = ROW_W + 1;
  localparam int BEAT_IDX_W = 7;
  localparam int BEAT_CNT_W = BEAT_IDX_W + 1;
  localparam int MOTHER_W = 3 * ENC_STEPS;
  localparam int KEPT_W = $clog2(MOTHER_W + 1);
  localparam int EXT_PHASES = 48;
  localparam int PHASE_W = 4;
  localparam int FILL_W = $clog2(COD_BEAT_W);
  localparam int TRELLIS_W = 3;
  localparam int REP_MAX = 4;
  localparam int REP_W = $clog2(REP_MAX);

  // Job fields kept with an input buffer
  typedef struct packed {
    logic [QUEUE_W-1:0]    qid;
    logic [TAG_W-1:0]      tag;
    logic [CPL_IDX_W-1:0]  cpl_idx;
    logic [K_W-1:0]        k;
    logic [CHUNK_W-1:0]    chunks;
    logic                  duo;
    logic [2:0]            steps_mod7;
    logic [P_W-1:0]        p;
    logic [3:0][P_W-1:0]   s;
    logic [4:0]            period;
    logic [REP_W-1:0]      rep_code;
    logic [PHASE_W:0]      phase_step;
    logic [EXT_PHASES-1:0] data_keep;
    logic [EXT_PHASES-1:0] parity_keep;
  } alf_enc_ctx_t;

  // Interleaver tables of one buffer, filled by the setup unit
  typedef struct packed {
    logic [ENC_BANKS-1:0][ROW_W-1:0]      row_offset;
    logic [ENC_STEPS-1:0][BANK_SEL_W-1:0] step_bank;
    logic [ROW_W-1:0]                     row_step;
  } alf_enc_ilv_t;

  // Coded beat queued for the output, before repetition; count and last_phase describe the
  // last port beat after repetition
  typedef struct packed {
    logic [COD_BEAT_W-1:0] data;
    logic [7:0]            count;
    logic [REP_W-1:0]      last_phase;
    logic [REP_W-1:0]      rep_code;
    logic                  last;
    logic [TAG_W-1:0]      tag;
    logic [CPL_IDX_W-1:0]  cpl_idx;
  } alf_enc_beat_t;

  // One step of the binary constituent; state bits are {s1, s2, s3}
  function automatic logic [TRELLIS_W-1:0] trellis_next(logic [TRELLIS_W-1:0] state, logic u);
    logic feedback;
    feedback = u ^ state[1] ^ state[0];
    return {feedback, state[2], state[1]};
  endfunction

  function automatic logic trellis_parity(logic [TRELLIS_W-1:0] state, logic u);
    return u ^ state[2] ^ state[1];
  endfunction

  // One couple (a, b) of the duo-binary constituent
  function automatic logic duo_feedback(logic [TRELLIS_W-1:0] state, logic a, logic b);
    return a ^ b ^ state[2] ^ state[0];
  endfunction

  function automatic logic [TRELLIS_W-1:0] duo_next(logic [TRELLIS_W-1:0] state, logic a, logic b);
    return {duo_feedback(state, a, b), state[2] ^ b, state[1] ^ b};
  endfunction

  // Parity Y on the first bit of a couple and W on the second
  function automatic logic duo_parity(logic [TRELLIS_W-1:0] state, logic a, logic b, logic second);
    logic feedback;
    feedback = duo_feedback(state, a, b);
    return second ? feedback ^ state[0] : feedback ^ state[1] ^ state[0];
  endfunction

  // State after the first n bits from a start state; the duo-binary code takes them in couples
  function automatic logic [TRELLIS_W-1:0] trellis_run(logic duo, logic [TRELLIS_W-1:0] state,
                                                       logic [63:0] u, int n);
    logic [TRELLIS_W-1:0] current;
    current = state;
    if (duo) begin
      for (int j = 0; j < (n >> 1); j++) current = duo_next(current, u[2*j], u[2*j+1]);
    end else begin
      for (int i = 0; i < n; i++) current = trellis_next(current, u[i]);
    end
    return current;
  endfunction

  // Parity of bit t from a start state
  function automatic logic bit_parity(logic duo, logic [TRELLIS_W-1:0] state, logic [63:0] u,
                                      int t);
    logic [TRELLIS_W-1:0] current;
    int first;
    first   = duo ? (t & ~1) : t;
    current = trellis_run(duo, state, u, first);
    if (duo) return duo_parity(current, u[first], u[first+1], (t & 1) == 1);
    return trellis_parity(current, u[t]);
  endfunction

  // Row r of the state jump over n bits: input part and state part
  function automatic logic [63:0] jump_input_row(logic duo, int n, int r);
    logic [63:0] row;
    logic [TRELLIS_W-1:0] state;
    row = '0;
    for (int k = 0; k < n; k++) begin
      state  = trellis_run(duo, '0, 64'(1) << k, n);
      row[k] = state[r];
    end
    return row;
  endfunction

  function automatic logic [TRELLIS_W-1:0] jump_state_row(logic duo, int n, int r);
    logic [TRELLIS_W-1:0] row;
    logic [TRELLIS_W-1:0] state;
    for (int j = 0; j < TRELLIS_W; j++) begin
      state  = trellis_run(duo, TRELLIS_W'(1) << j, '0, n);
      row[j] = state[r];
    end
    return row;
  endfunction

  // Parity of bit t inside a chunk: input part and start-state part. A duo-binary Y also
  // depends on the B bit after it.
  function automatic logic [63:0] parity_input_row(logic duo, int t);
    logic [63:0] row;
    row = '0;
    for (int k = 0; k < ENC_STEPS; k++) row[k] = bit_parity(duo, '0, 64'(1) << k, t);
    return row;
  endfunction

  function automatic logic [TRELLIS_W-1:0] parity_state_row(logic duo, int t);
    logic [TRELLIS_W-1:0] row;
    for (int j = 0; j < TRELLIS_W; j++) row[j] = bit_parity(duo, TRELLIS_W'(1) << j, '0, t);
    return row;
  endfunction

  // Circulation state: the C with A^r C xor C = Z, for r = 1 to 6 steps (couples when duo)
  function automatic logic [TRELLIS_W-1:0] circulation(logic duo, int r,
                                                       logic [TRELLIS_W-1:0] final_state);
    logic [TRELLIS_W-1:0] found;
    int bits;
    bits  = duo ? 2 * r : r;
    found = '0;
    for (int c = 0; c < 8; c++) begin
      if ((trellis_run(duo, TRELLIS_W'(c), '0, bits) ^ TRELLIS_W'(c)) == final_state) begin
        found = TRELLIS_W'(c);
      end
    end
    return found;
  endfunction

  // K mod 7 from the octal digits of K, because 8 mod 7 = 1
  function automatic logic [2:0] mod7(logic [K_W-1:0] k);
    logic [14:0] digits;
    logic [ 5:0] sum;
    logic [ 3:0] fold;
    digits = 15'(k);
    sum = '0;
    for (int d = 0; d < 15; d += 3) sum = sum + 6'(digits[d+:3]);
    fold = 4'(sum[2:0]) + 4'(sum[5:3]);
    fold = 4'(fold[2:0]) + 4'(fold[3]);
    return (fold[2:0] == 3'd7) ? 3'd0 : fold[2:0];
  endfunction

  // Permutation is contention-free over the four residues
  function automatic logic contention_free(logic [P_W-1:0] p, logic [3:0][P_W-1:0] s);
    logic [3:0][1:0] residue;
    logic ok;
    for (int l = 0; l < 4; l++) residue[l] = 2'(p[1:0] * 2'(l)) + s[l][1:0];
    ok = 1'b1;
    for (int a = 0; a < 4; a++) begin
      for (int b = a + 1; b < 4; b++) if (residue[a] == residue[b]) ok = 1'b0;
    end
    return ok;
  endfunction

  // Mask repeated over 48 phases, and 32 mod T; the divisions are on loop constants
  function automatic logic [EXT_PHASES-1:0] repeat_mask(logic [15:0] mask, logic [4:0] period);
    logic [EXT_PHASES-1:0] ext;
    ext = '0;
    for (int t = 1; t <= PERIOD_MAX; t++) begin
      if (32'(period) == t) begin
        for (int m = 0; m < EXT_PHASES; m++) ext[m] = mask[m%t];
      end
    end
    return ext;
  endfunction

  function automatic logic [PHASE_W:0] chunk_phase_step(logic [4:0] period);
    logic [PHASE_W:0] step;
    step = '0;
    for (int t = 1; t <= PERIOD_MAX; t++) begin
      if (32'(period) == t) step = (PHASE_W + 1)'(ENC_STEPS % t);
    end
    return step;
  endfunction

endpackage
