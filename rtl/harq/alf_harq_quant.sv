// HARQ quantize and pack stage

module alf_harq_quant
  import alf_pkg::*;
#(
    parameter int CYCLE_W = 9
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [AXI_DATA_W-1:0] in_sums,
    input  logic [   CYCLE_W-1:0] in_cycle,
    input  logic [HARQ_CNT_W-1:0] in_count,
    input  logic                  in_format,
    input  logic                  drop,
    output logic                  busy,
    output logic                  out_push,
    output logic [AXI_DATA_W-1:0] out_data,
    input  logic                  out_room
);

  localparam int VALUES = AXI_DATA_W / HARQ_W;
  localparam int VALUE_LSB = $clog2(VALUES);
  localparam int INDEX_W = 16;
  localparam int DITHER_W = 4;
  localparam int GAP_MAX = 1 << DITHER_W;
  localparam int LEVEL_W = $clog2(HARQ_LEVELS_N);
  localparam int CODES_W = VALUES * HARQ_CODE_W;

  typedef logic [HARQ_LEVELS_N-2:0][LEVEL_W-1:0] shifts_t;

  // Shift of the offset in each gap to sixteenths, for gaps that are powers of two up to 16
  function automatic shifts_t gap_shifts();
    shifts_t shifts;
    for (int m = 0; m < HARQ_LEVELS_N - 1; m++) begin
      shifts[m] = LEVEL_W'(DITHER_W - $clog2(int'(HARQ_LEVELS[m+1]) - int'(HARQ_LEVELS[m])));
    end
    return shifts;
  endfunction

  // Levels that the shift can place: L(0) = 0 and every gap a power of two up to 16
  function automatic logic gaps_valid();
    logic valid;
    valid = HARQ_LEVELS[0] == '0;
    for (int m = 0; m < HARQ_LEVELS_N - 1; m++) begin
      int gap;
      gap   = int'(HARQ_LEVELS[m+1]) - int'(HARQ_LEVELS[m]);
      valid = valid && gap > 0 && gap <= GAP_MAX && (gap & (gap - 1)) == 0;
    end
    return valid;
  endfunction

  localparam shifts_t GAP_SHIFTS = gap_shifts();

  // COUNT term of the dither, bit-reversed
  function automatic logic [DITHER_W-1:0] count_term(logic [HARQ_CNT_W-1:0] c);
    logic [DITHER_W-1:0] count_sum;
    logic [DITHER_W-1:0] reversed;
    count_sum = c[3:0] + c[7:4];
    for (int b = 0; b < DITHER_W; b++) reversed[b] = count_sum[DITHER_W-1-b];
    return reversed;
  endfunction

  // Dither of value v, with the COUNT term taken from its stage register
  function automatic logic [DITHER_W-1:0] dither(logic [INDEX_W-1:0] v, logic [DITHER_W-1:0] term);
    logic [DITHER_W-1:0] reversed;
    for (int b = 0; b < DITHER_W; b++) reversed[b] = v[DITHER_W-1-b];
    return reversed ^ v[7:4] ^ v[11:8] ^ v[15:12] ^ term;
  endfunction

  // Round a sum to a code: find its gap, place it in sixteenths, and round up above the dither
  function automatic logic [HARQ_CODE_W-1:0] quantize(logic [HARQ_W-1:0] sum,
                                                      logic [DITHER_W-1:0] threshold);
    logic [HARQ_MAG_W-1:0] magnitude;
    logic [HARQ_LEVELS_N-1:0] above;
    logic [LEVEL_W-1:0] lower;
    logic [DITHER_W-1:0] position;
    logic [LEVEL_W-1:0] rounded;
    logic [HARQ_CODE_W-1:0] code;
    magnitude = HARQ_MAG_W'(sum[HARQ_W-1] ? -sum : sum);
    for (int m = 0; m < HARQ_LEVELS_N; m++) above[m] = magnitude >= HARQ_LEVELS[m];
    lower = '0;
    position = '0;
    for (int m = 1; m < HARQ_LEVELS_N; m++) begin
      if (above[m]) lower = LEVEL_W'(m);
    end
    for (int m = 0; m < HARQ_LEVELS_N - 1; m++) begin
      if (above[m] && !above[m+1]) begin
        position = DITHER_W'((magnitude - HARQ_LEVELS[m]) << GAP_SHIFTS[m]);
      end
    end
    rounded = lower;
    if (!above[HARQ_LEVELS_N-1] && position > threshold) rounded = lower + LEVEL_W'(1);
    code = {sum[HARQ_W-1], rounded};
    if (rounded == '0) code = '0;
    return code;
  endfunction

  logic                                 stage_valid;
  logic [  VALUES-1:0][     HARQ_W-1:0] stage_sums;
  logic [ CYCLE_W-1:0]                  stage_cycle;
  logic [DITHER_W-1:0]                  stage_term;
  logic                                 stage_format;
  logic                                 stage_push;
  logic [  VALUES-1:0][HARQ_CODE_W-1:0] codes;
  logic [ CODES_W-1:0]                  first_half;
  logic                                 half_held;

  // A beat of sums, or the second half of a beat of codes, waits for room in the write buffer.
  // The first half of a beat of codes moves on at once.
  assign stage_push = stage_valid && (stage_format == HARQ_FMT_SUMS || stage_cycle[0]);
  assign in_ready = !stage_push || out_room;
  assign out_push = stage_push && out_room && !drop;
  assign busy = stage_valid || half_held;

  // Quantize the values of this cycle, value v = 64 * cycle + j
  always_comb begin
    for (int j = 0; j < VALUES; j++) begin
      logic [INDEX_W-1:0] v;
      v = INDEX_W'({stage_cycle, VALUE_LSB'(j)});
      codes[j] = quantize(stage_sums[j], dither(v, stage_term));
    end
  end

  // Pack two cycles of codes into one beat, low half first
  assign out_data = (stage_format == HARQ_FMT_CODES) ? {codes, first_half} : stage_sums;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      half_held   <= 1'b0;
    end else if (drop) begin
      stage_valid <= 1'b0;
      half_held   <= 1'b0;
    end else begin
      if (in_ready) stage_valid <= in_valid;
      if (stage_valid && stage_format == HARQ_FMT_CODES && !stage_cycle[0]) half_held <= 1'b1;
      else if (out_push) half_held <= 1'b0;
    end
  end

  // Load the wide registers on flops alone, so the late step decision enables none of them
  always_ff @(posedge clk) begin
    if (in_ready) begin
      stage_sums   <= in_sums;
      stage_cycle  <= in_cycle;
      stage_term   <= count_term(in_count);
      stage_format <= in_format;
    end
    if (stage_valid && !stage_cycle[0]) first_half <= codes;
  end

`ifndef SYNTHESIS
  a_levels :
  assert property (@(posedge clk) gaps_valid());
  // A sum is limited to -127..127, so its magnitude fits seven bits
  function automatic logic sums_in_range(logic [VALUES-1:0][HARQ_W-1:0] sums);
    logic in_range;
    in_range = 1'b1;
    for (int j = 0; j < VALUES; j++) in_range = in_range && sums[j] != {1'b1, (HARQ_W - 1)'(0)};
    return in_range;
  endfunction

  a_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> sums_in_range(stage_sums));
  a_drop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> !in_valid);
  // Halves of a beat of codes arrive in pairs, with nothing of another job between them
  a_half_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid && stage_format == HARQ_FMT_CODES |->
                       half_held == stage_cycle[0]);
  a_half_next :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && in_ready && half_held && !stage_valid |->
                       in_format == HARQ_FMT_CODES && in_cycle[0]);
  a_format_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && in_ready && stage_valid |-> in_format == stage_format);
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_room);

  // Judge the ports in reset only after the flops have seen a reset event. Before the first
  // fall of rst_n or the first clock edge in reset they hold the simulator's initial values,
  // which the level-sensitive reset of the silicon never shows.
  logic reset_applied;
  initial reset_applied = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !out_push && !busy);
`endif

endmodule
