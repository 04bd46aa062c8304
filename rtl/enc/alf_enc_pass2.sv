// Encoder pass 2: both constituents, puncturing and packing

module alf_enc_pass2
  import alf_pkg::*;
  import alf_enc_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int WORDS = CFG.k_max / BIT_BEAT_W,
    localparam int WORD_W = $clog2(WORDS)
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               start_valid,
    output logic                                               start_ready,
    input  logic          [    BUF_W-1:0]                      start_buf,
    input  alf_enc_ctx_t                                       start_ctx,
    input  logic          [TRELLIS_W-1:0]                      start_z1,
    input  logic          [TRELLIS_W-1:0]                      start_z2,
    input  alf_enc_ilv_t  [ NUM_BUFS-1:0]                      tables,
    input  logic          [ NUM_BUFS-1:0][   CHUNK_W-1:0]      chunks,
    output logic                                               nat_read_valid,
    output logic          [   WORD_W-1:0]                      nat_read_addr,
    input  logic          [ NUM_BUFS-1:0][BIT_BEAT_W-1:0]      nat_read_data,
    output logic                                               ilv_read_valid,
    output logic          [    BUF_W-1:0]                      read_buf,
    output logic          [ENC_BANKS-1:0][    WORD_W-1:0]      ilv_read_addr,
    input  logic          [ NUM_BUFS-1:0][ ENC_BANKS-1:0][1:0] ilv_read_data,
    output logic                                               release_valid,
    output logic          [    BUF_W-1:0]                      release_buf,
    output logic                                               beat_valid,
    input  logic                                               beat_ready,
    output alf_enc_beat_t                                      beat
);

  localparam int OUT_DEPTH = 16;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int GROUPS = ENC_STEPS / 4;
  localparam int SHIFT_STAGES = KEPT_W;
  localparam int SPLIT_STAGE = 4;

  // Item carried along the pipeline
  typedef struct packed {
    logic                 valid;
    logic                 flush;
    logic                 first;
    logic                 last;
    logic                 duo;
    logic [ENC_STEPS-1:0] keep_data;
    logic [ENC_STEPS-1:0] keep_parity;
    logic [TRELLIS_W-1:0] init1;
    logic [TRELLIS_W-1:0] init2;
    logic [TAG_W-1:0]     tag;
    logic [CPL_IDX_W-1:0] cpl_idx;
    logic [REP_W-1:0]     rep_code;
  } item_t;

  // Issue state
  logic                                     active;
  logic                                     flush_next;
  logic         [    BUF_W-1:0]             buf_id;
  alf_enc_ctx_t                             ctx;
  logic         [  CHUNK_W-1:0]             chunk;
  logic         [  PHASE_W-1:0]             phase;
  logic         [    PHASE_W:0]             phase_sum;
  logic         [TRELLIS_W-1:0]             init1;
  logic         [TRELLIS_W-1:0]             init2;
  logic                                     issue_ok;
  logic                                     issue_chunk;
  logic                                     issue_flush;
  logic                                     issue_last;
  item_t                                    issue_item;
  logic         [OUT_CNT_W-1:0]             out_count;
  logic         [OUT_CNT_W-1:0]             in_flight;
  logic                                     out_ready;
  logic         [          1:0]             release_pipe;
  logic         [    BUF_W-1:0]             release_buf_q;

  // Pipeline registers
  item_t                                    item_a;
  item_t                                    item_d;
  item_t                                    item_b;
  item_t                                    item_e1;
  item_t                                    item_e2;
  item_t                                    item_c1;
  item_t                                    item_c2;
  logic                                     nat_odd_a;
  logic                                     nat_odd_d;
  logic         [    BUF_W-1:0]             nat_buf_d;
  logic                                     bits_valid;
  logic         [ENC_STEPS-1:0]             bits_ilv;
  logic         [ENC_STEPS-1:0]             bits_nat;

  logic         [ENC_STEPS-1:0]             zero_parity1;
  logic         [ENC_STEPS-1:0]             zero_parity2;
  logic         [TRELLIS_W-1:0]             chunk_input1;
  logic         [TRELLIS_W-1:0]             chunk_input2;
  logic         [ENC_STEPS-1:0]             sys_e1;
  logic         [ENC_STEPS-1:0][       3:0] local_prefix;
  logic         [ENC_STEPS-1:0][KEPT_W-1:0] kept_before;
  logic         [   KEPT_W-1:0]             kept_e1;
  logic         [   GROUPS-1:0][       3:0] group_sum;
  logic         [TRELLIS_W-1:0]             state1;
  logic         [TRELLIS_W-1:0]             state2;
  logic         [TRELLIS_W-1:0]             state1_in;
  logic         [TRELLIS_W-1:0]             state2_in;
  logic         [ MOTHER_W-1:0]             mother_bits;
  logic         [ MOTHER_W-1:0]             mother_keep;
  logic         [ MOTHER_W-1:0][KEPT_W-1:0] mother_shift;
  logic         [   KEPT_W-1:0]             kept_e2;
  logic         [   KEPT_W-1:0]             kept_c1;
  logic         [ MOTHER_W-1:0]             c2_bits;
  logic         [   KEPT_W-1:0]             kept_c2;

  // Circulation states of both codes, indexed by the steps mod 7 and the final state from zero
  logic         [TRELLIS_W-1:0]             circ_table    [2][7][8];
  for (genvar code = 0; code < 2; code++) begin : g_circ_code
    for (genvar r = 0; r < 7; r++) begin : g_circ_mod
      for (genvar z = 0; z < 8; z++) begin : g_circ_state
        localparam logic [TRELLIS_W-1:0] CIRC = circulation(1'(code), r, TRELLIS_W'(z));
        assign circ_table[code][r][z] = CIRC;
      end
    end
  end

  // Issue a chunk or the flush when every item in flight still fits the output queue
  assign issue_ok = active && ((32'(out_count) + 32'(in_flight)) < OUT_DEPTH);
  assign issue_chunk = issue_ok && !flush_next;
  assign issue_flush = issue_ok && flush_next;
  assign issue_last = (chunk == ctx.chunks - CHUNK_W'(1));
  assign start_ready = !active || issue_flush;
  assign phase_sum = (PHASE_W + 1)'(phase) + ctx.phase_step;

  always_comb begin
    issue_item = '0;
    issue_item.valid = issue_ok;
    issue_item.flush = flush_next;
    issue_item.first = (chunk == '0);
    issue_item.last = issue_last;
    issue_item.duo = ctx.duo;
    issue_item.keep_data = ctx.data_keep[6'(phase)+:ENC_STEPS];
    issue_item.keep_parity = ctx.parity_keep[6'(phase)+:ENC_STEPS];
    issue_item.init1 = init1;
    issue_item.init2 = init2;
    issue_item.tag = ctx.tag;
    issue_item.cpl_idx = ctx.cpl_idx;
    issue_item.rep_code = ctx.rep_code;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      flush_next <= 1'b0;
      buf_id <= '0;
      chunk <= '0;
      phase <= '0;
      init1 <= '0;
      init2 <= '0;
      release_pipe <= '0;
      release_buf_q <= '0;
    end else begin
      release_pipe <= {release_pipe[0], issue_flush};
      if (issue_flush) release_buf_q <= buf_id;
      if (start_valid && start_ready) begin
        active <= 1'b1;
        flush_next <= 1'b0;
        buf_id <= start_buf;
        chunk <= '0;
        phase <= '0;
        init1 <= circ_table[start_ctx.duo][start_ctx.steps_mod7][start_z1];
        init2 <= circ_table[start_ctx.duo][start_ctx.steps_mod7][start_z2];
      end else if (issue_flush) begin
        active <= 1'b0;
        flush_next <= 1'b0;
      end else if (issue_chunk) begin
        chunk <= chunk + CHUNK_W'(1);
        phase <= (phase_sum >= (PHASE_W + 1)'(ctx.period)) ? PHASE_W'(phase_sum - (PHASE_W + 1)'(ctx.period)) :
            PHASE_W'(phase_sum);
        flush_next <= issue_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid && start_ready) ctx <= start_ctx;
  end

  assign release_valid = release_pipe[1];
  assign release_buf   = release_buf_q;

  // Interleaved bits for the second constituent
  alf_enc_ilv_read #(
      .CFG(CFG)
  ) u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .tables     (tables),
      .chunks     (chunks),
      .issue_valid(issue_chunk),
      .issue_first(chunk == '0),
      .issue_buf  (buf_id),
      .read_valid (ilv_read_valid),
      .read_buf   (read_buf),
      .read_addr  (ilv_read_addr),
      .read_data  (ilv_read_data),
      .bits_valid (bits_valid),
      .bits       (bits_ilv)
  );

  // Natural bits, read beside the interleaved ones
  assign nat_read_valid = ilv_read_valid;
  always_ff @(posedge clk) begin
    if (issue_chunk) begin
      nat_read_addr <= WORD_W'(chunk >> 1);
      nat_odd_a <= chunk[0];
    end
    nat_odd_d <= nat_odd_a;
    nat_buf_d <= read_buf;
    bits_nat  <= nat_odd_d ? nat_read_data[nat_buf_d][ENC_STEPS+:ENC_STEPS] :
        nat_read_data[nat_buf_d][ENC_STEPS-1:0];
  end

  // Zero-state parity and chunk input of both constituents, with the matrices of the item's code
  for (genvar t = 0; t < ENC_STEPS; t++) begin : g_parity
    localparam logic [ENC_STEPS-1:0] BINARY_ROW = ENC_STEPS'(parity_input_row(1'b0, t));
    localparam logic [ENC_STEPS-1:0] DUO_ROW = ENC_STEPS'(parity_input_row(1'b1, t));
    logic [ENC_STEPS-1:0] input_row;
    assign input_row = item_b.duo ? DUO_ROW : BINARY_ROW;
    always_ff @(posedge clk) begin
      zero_parity1[t] <= ^(input_row & bits_nat);
      zero_parity2[t] <= ^(input_row & bits_ilv);
    end
  end

  logic [TRELLIS_W-1:0] chunk_input1_c;
  logic [TRELLIS_W-1:0] chunk_input2_c;

  alf_enc_jump #(
      .STEPS(ENC_STEPS)
  ) u_input1 (
      .duo       (item_b.duo),
      .state     ('0),
      .u         (bits_nat),
      .next_state(chunk_input1_c)
  );

  alf_enc_jump #(
      .STEPS(ENC_STEPS)
  ) u_input2 (
      .duo       (item_b.duo),
      .state     ('0),
      .u         (bits_ilv),
      .next_state(chunk_input2_c)
  );

  always_ff @(posedge clk) begin
    chunk_input1 <= chunk_input1_c;
    chunk_input2 <= chunk_input2_c;
    sys_e1 <= bits_nat;
  end

  // Count the kept bits ahead of each position, in groups of four and then across groups
  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [3:0] sum;
      sum = '0;
      for (int i = 0; i < 4; i++) begin
        local_prefix[4*g+i] <= sum;
        sum = sum + 4'(item_d.keep_data[4*g+i]) + 4'({item_d.keep_parity[4*g+i], 1'b0});
      end
      group_sum[g] <= sum;
    end
  end

  always_ff @(posedge clk) begin
    logic [KEPT_W-1:0] offset;
    offset = '0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < 4; i++) kept_before[4*g+i] <= offset + KEPT_W'(local_prefix[4*g+i]);
      offset = offset + KEPT_W'(group_sum[g]);
    end
    kept_e1 <= item_b.flush ? '0 : offset;
  end

  // State recursion from the circulation state
  assign state1_in = item_e1.first ? item_e1.init1 : state1;
  assign state2_in = item_e1.first ? item_e1.init2 : state2;

  for (genvar r = 0; r < TRELLIS_W; r++) begin : g_state
    localparam logic [TRELLIS_W-1:0] BINARY_ROW = jump_state_row(1'b0, ENC_STEPS, r);
    localparam logic [TRELLIS_W-1:0] DUO_ROW = jump_state_row(1'b1, ENC_STEPS, r);
    logic [TRELLIS_W-1:0] state_row;
    assign state_row = item_e1.duo ? DUO_ROW : BINARY_ROW;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state1[r] <= 1'b0;
        state2[r] <= 1'b0;
      end else if (item_e1.valid && !item_e1.flush) begin
        state1[r] <= (^(state_row & state1_in)) ^ chunk_input1[r];
        state2[r] <= (^(state_row & state2_in)) ^ chunk_input2[r];
      end
    end
  end

  // Mother bits in transmission order, with the shift that packs each kept bit
  for (genvar t = 0; t < ENC_STEPS; t++) begin : g_mother
    localparam logic [TRELLIS_W-1:0] BINARY_ROW = parity_state_row(1'b0, t);
    localparam logic [TRELLIS_W-1:0] DUO_ROW = parity_state_row(1'b1, t);
    logic [TRELLIS_W-1:0] state_row;
    assign state_row = item_e1.duo ? DUO_ROW : BINARY_ROW;
    always_ff @(posedge clk) begin
      mother_bits[3*t] <= sys_e1[t] && item_e1.keep_data[t];
      mother_bits[3*t+1] <= (zero_parity1[t] ^ (^(state_row & state1_in))) && item_e1.keep_parity[t];
      mother_bits[3*t+2] <= (zero_parity2[t] ^ (^(state_row & state2_in))) && item_e1.keep_parity[t];
      mother_keep[3*t] <= item_e1.keep_data[t];
      mother_keep[3*t+1] <= item_e1.keep_parity[t];
      mother_keep[3*t+2] <= item_e1.keep_parity[t];
      mother_shift[3*t] <= KEPT_W'(3 * t) - kept_before[t];
      mother_shift[3*t+1] <= KEPT_W'(3 * t + 1) - kept_before[t] - KEPT_W'(item_e1.keep_data[t]);
      mother_shift[3*t+2] <= KEPT_W'(3 * t + 2) - kept_before[t] - KEPT_W'(item_e1.keep_data[t]) -
          KEPT_W'(item_e1.keep_parity[t]);
    end
  end

  always_ff @(posedge clk) kept_e2 <= kept_e1;

  // Pack kept bits to the bottom, lowest shift bit first, so that no two kept bits meet
  typedef struct packed {
    logic [MOTHER_W-1:0]             bits;
    logic [MOTHER_W-1:0]             keep;
    logic [MOTHER_W-1:0][KEPT_W-1:0] shift;
  } compact_t;

  function automatic compact_t compact_stage(int stage, compact_t in);
    compact_t out;
    int distance;
    distance = 1 << stage;
    out = '0;
    for (int i = 0; i < MOTHER_W; i++) begin
      if (i + distance < MOTHER_W && in.keep[i+distance] && in.shift[i+distance][stage]) begin
        out.bits[i]  = in.bits[i+distance];
        out.keep[i]  = 1'b1;
        out.shift[i] = in.shift[i+distance];
      end else if (in.keep[i] && !in.shift[i][stage]) begin
        out.bits[i]  = in.bits[i];
        out.keep[i]  = 1'b1;
        out.shift[i] = in.shift[i];
      end
    end
    return out;
  endfunction

  compact_t compact_in;
  compact_t compact_mid;
  compact_t compact_mid_q;
  compact_t compact_out;

  assign compact_in = '{bits: mother_bits, keep: mother_keep, shift: mother_shift};

  always_comb begin
    compact_mid = compact_in;
    for (int stage = 0; stage < SPLIT_STAGE; stage++)
    compact_mid = compact_stage(stage, compact_mid);
    compact_out = compact_mid_q;
    for (int stage = SPLIT_STAGE; stage < SHIFT_STAGES; stage++) begin
      compact_out = compact_stage(stage, compact_out);
    end
  end

  always_ff @(posedge clk) begin
    compact_mid_q <= compact_mid;
    kept_c1 <= kept_e2;
    c2_bits <= compact_out.bits;
    kept_c2 <= kept_c1;
  end

  // Item pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_a  <= '0;
      item_d  <= '0;
      item_b  <= '0;
      item_e1 <= '0;
      item_e2 <= '0;
      item_c1 <= '0;
      item_c2 <= '0;
    end else begin
      item_a  <= issue_item;
      item_d  <= item_a;
      item_b  <= item_d;
      item_e1 <= item_b;
      item_e2 <= item_e1;
      item_c1 <= item_e2;
      item_c2 <= item_c1;
    end
  end

  // Beat packing
  logic          [  COD_BEAT_W-1:0] acc;
  logic          [      FILL_W-1:0] fill;
  logic          [2*COD_BEAT_W-1:0] joined;
  logic          [      FILL_W+1:0] total_bits;
  logic                             push;
  alf_enc_beat_t                    push_beat;

  assign joined = {{COD_BEAT_W{1'b0}}, acc} | ((2 * COD_BEAT_W)'(c2_bits) << fill);
  assign total_bits = (FILL_W + 2)'(fill) + (FILL_W + 2)'(kept_c2);

  // Length of the flushed bits after repetition, REP*fill, which the repeater needs early
  logic [FILL_W+REP_W-1:0] rep_fill;
  logic [       REP_W-1:0] flush_phase;

  always_comb begin
    case (item_c2.rep_code)
      2'd0: rep_fill = (FILL_W + REP_W)'(fill);
      2'd1: rep_fill = (FILL_W + REP_W)'(fill) << 1;
      2'd2: rep_fill = (FILL_W + REP_W)'(fill) + ((FILL_W + REP_W)'(fill) << 1);
      default: rep_fill = (FILL_W + REP_W)'(fill) << 2;
    endcase
  end

  assign flush_phase = REP_W'((rep_fill - (FILL_W + REP_W)'(1)) >> FILL_W);

  always_comb begin
    push = 1'b0;
    push_beat = '0;
    push_beat.tag = item_c2.tag;
    push_beat.cpl_idx = item_c2.cpl_idx;
    push_beat.rep_code = item_c2.rep_code;
    if (item_c2.valid) begin
      if (item_c2.flush) begin
        push = (fill != '0);
        push_beat.data = acc;
        push_beat.count = 8'(rep_fill[FILL_W-1:0]);
        push_beat.last_phase = flush_phase;
        push_beat.last = 1'b1;
      end else if (total_bits >= (FILL_W + 2)'(COD_BEAT_W)) begin
        push = 1'b1;
        push_beat.data = joined[COD_BEAT_W-1:0];
        push_beat.count = '0;
        push_beat.last_phase = item_c2.rep_code;
        push_beat.last = item_c2.last && (total_bits == (FILL_W + 2)'(COD_BEAT_W));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc  <= '0;
      fill <= '0;
    end else if (item_c2.valid) begin
      if (item_c2.flush) begin
        acc  <= '0;
        fill <= '0;
      end else if (total_bits >= (FILL_W + 2)'(COD_BEAT_W)) begin
        acc  <= joined[2*COD_BEAT_W-1:COD_BEAT_W];
        fill <= FILL_W'(total_bits - (FILL_W + 2)'(COD_BEAT_W));
      end else begin
        acc  <= joined[COD_BEAT_W-1:0];
        fill <= FILL_W'(total_bits);
      end
    end
  end

  // Items between issue and packing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= '0;
    else in_flight <= in_flight + OUT_CNT_W'(issue_ok) - OUT_CNT_W'(item_c2.valid);
  end

  // Output queue
  alf_fifo #(
      .T    (alf_enc_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (out_ready),
      .in_data  (push_beat),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat),
      .count    (out_count)
  );

`ifndef SYNTHESIS
  // Count the coded bits and TLAST beats of the block at the packer
  localparam int BLOCK_BITS_W = $clog2(3 * CFG.k_max + 1);
  logic [BLOCK_BITS_W-1:0] block_bits;
  logic [BLOCK_BITS_W-1:0] block_bits_next;
  logic [             1:0] block_lasts;
  logic                    push_last;

  assign push_last = push && push_beat.last;
  assign block_bits_next = block_bits + BLOCK_BITS_W'(kept_c2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_bits  <= '0;
      block_lasts <= '0;
    end else if (item_c2.valid) begin
      if (item_c2.flush) begin
        block_bits  <= '0;
        block_lasts <= '0;
      end else begin
        block_bits  <= block_bits_next;
        block_lasts <= block_lasts + 2'(push_last);
      end
    end
  end

  // Bits of a FIFO beat after repetition, from its last port beat and count
  int push_length;
  int last_bits;

  assign push_length = COD_BEAT_W * int'(push_beat.last_phase) +
      ((push_beat.count == '0) ? COD_BEAT_W : int'(push_beat.count));
  assign last_bits = (block_bits_next[FILL_W-1:0] == '0) ? COD_BEAT_W : int'(block_bits_next[FILL_W-1:0]);

  a_one_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   item_c2.valid && item_c2.flush |-> (32'(block_lasts) + 32'(push_last)) == 1);
  a_last_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   push_last |-> push_length == (int'(push_beat.rep_code) + 1) * last_bits);
  a_full_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   push && !push_beat.last |-> push_length == (int'(push_beat.rep_code) + 1) * COD_BEAT_W);
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> out_ready);
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ));
  a_chunk_bits :
  assert property (@(posedge clk) disable iff (!rst_n) item_c2.valid && !item_c2.flush |-> kept_c2 != '0);
  a_bits_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) item_b.valid && !item_b.flush |-> bits_valid);
  a_fill_flush :
  assert property (@(posedge clk) disable iff (!rst_n) item_c2.valid && item_c2.flush |-> kept_c2 == '0);
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(in_flight) <= 8);
  a_circular :
  assert property (@(posedge clk) disable iff (!rst_n)
                   item_e2.valid && item_e2.last && !item_e2.flush |->
                   state1 == item_e2.init1 && state2 == item_e2.init2);
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> 32'(phase) < 32'(ctx.period));
`endif

endmodule
