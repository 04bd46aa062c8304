// Rate recovery repetition combiner

module alf_rr_rep
  import alf_pkg::*;
  import alf_front_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         run,
    input  logic         in_valid,
    input  alf_rr_raw_t  in_item,
    output logic         out_valid,
    output alf_rr_item_t out_item
);

  localparam int NVAL = LLR_PER_BEAT;
  localparam int PHASE_W = $clog2(REP_MAX);
  localparam int TOTAL_W = $clog2(REP_MAX * LLR_PER_BEAT + 1);
  localparam int THIRD_MUL = 171;
  localparam int THIRD_SHIFT = 9;

  typedef logic signed [COMB_W-1:0] sum_t;

  // Sum LLRs lo to hi of the beat, sign-extended to the combined width
  function automatic sum_t range_sum(logic [NVAL-1:0][LLR_IN_W-1:0] llr, int lo, int hi);
    sum_t total;
    total = '0;
    for (int i = lo; i <= hi; i++) total = total + COMB_W'($signed(llr[i]));
    return total;
  endfunction

  // First LLR of the run that straddles the end of beat p of a REP = 3 group
  function automatic int head_lo(int p);
    return 3 * (NVAL * (p + 1) / 3) - NVAL * p;
  endfunction

  logic [PHASE_W-1:0]             phase;
  logic                           first_owed;
  sum_t                           carry;
  logic [PHASE_W-1:0]             last_phase;
  logic                           group_done;
  logic                           emit;
  logic [TOTAL_W-1:0]             total;
  logic [ NLLR_W-1:0]             count_c;
  logic [TOTAL_W+7:0]             third;
  sum_t                           carry_c;
  logic [   NVAL-1:0]             write_c;
  sum_t [   NVAL-1:0]             slot_c;
  logic [ NVAL/2-1:0][COMB_W-1:0] pair;
  logic [ NVAL/4-1:0][COMB_W-1:0] quad;

  assign last_phase = PHASE_W'(in_item.plan.rep_code);
  assign group_done = in_item.last_good || (phase == last_phase);
  assign emit = in_valid && (in_item.end_fail || (in_item.data && group_done));

  // Pair and quad sums for REP = 2 and 4
  always_comb begin
    for (int j = 0; j < NVAL / 2; j++) pair[j] = range_sum(in_item.llr, 2 * j, 2 * j + 1);
    for (int j = 0; j < NVAL / 4; j++) quad[j] = sum_t'(pair[2*j]) + sum_t'(pair[2*j+1]);
  end

  // Select each slot's sum and the phase that writes it
  for (genvar v = 0; v < NVAL; v++) begin : g_slot
    localparam int PHASE2 = (2 * v) / NVAL;
    localparam int PHASE4 = (4 * v) / NVAL;
    localparam int PHASE3 = (3 * v) / NVAL;
    localparam int LO3 = 3 * v - NVAL * PHASE3;
    localparam bit STRADDLE = (LO3 + 2 >= NVAL);
    localparam int TAIL_HI = LO3 + 2 - NVAL;
    localparam int WRITE3 = STRADDLE ? PHASE3 + 1 : PHASE3;

    sum_t triple;
    if (STRADDLE) begin : g_straddle
      assign triple = carry + range_sum(in_item.llr, 0, TAIL_HI);
    end else begin : g_whole
      assign triple = range_sum(in_item.llr, LO3, LO3 + 2);
    end

    always_comb begin
      case (in_item.plan.rep_code)
        2'd0: begin
          write_c[v] = 1'b1;
          slot_c[v]  = sum_t'($signed(in_item.llr[v]));
        end
        2'd1: begin
          write_c[v] = (phase == PHASE_W'(PHASE2));
          slot_c[v]  = sum_t'(pair[v%(NVAL/2)]);
        end
        2'd2: begin
          write_c[v] = (phase == PHASE_W'(WRITE3));
          slot_c[v]  = triple;
        end
        default: begin
          write_c[v] = (phase == PHASE_W'(PHASE4));
          slot_c[v]  = sum_t'(quad[v%(NVAL/4)]);
        end
      endcase
    end
  end

  // Keep the head of a run that continues in the next beat; only REP = 3 has one
  always_comb begin
    carry_c = '0;
    for (int p = 0; p < 2; p++) begin
      if (phase == PHASE_W'(p)) carry_c = range_sum(in_item.llr, head_lo(p), NVAL - 1);
    end
  end

  // Count the values of the group; a good packet ends on a whole run
  always_comb begin
    total = TOTAL_W'(phase) * TOTAL_W'(NVAL) + TOTAL_W'(in_item.nllr);
    third = (TOTAL_W + 8)'(total) * (TOTAL_W + 8)'(THIRD_MUL);
    case (in_item.plan.rep_code)
      2'd0: count_c = NLLR_W'(total);
      2'd1: count_c = NLLR_W'(total >> 1);
      2'd2: count_c = NLLR_W'(third >> THIRD_SHIFT);
      default: count_c = NLLR_W'(total >> 2);
    endcase
  end

  // Run state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
      first_owed <= 1'b0;
      out_valid <= 1'b0;
    end else if (run) begin
      out_valid <= emit;
      if (in_valid) begin
        if (in_item.end_fail || group_done) phase <= '0;
        else if (in_item.data) phase <= phase + PHASE_W'(1);
        first_owed <= !emit && (first_owed || in_item.first);
      end
    end
  end

  // Combined values and the item fields
  always_ff @(posedge clk) begin
    if (run && in_valid) begin
      for (int v = 0; v < NVAL; v++) begin
        if (write_c[v]) out_item.value[v] <= slot_c[v];
      end
      carry <= carry_c;
      out_item.count <= count_c;
      out_item.first <= in_item.first || first_owed;
      out_item.data <= in_item.data;
      out_item.last_good <= in_item.last_good;
      out_item.end_fail <= in_item.end_fail;
      out_item.code <= in_item.code;
      out_item.plan <= in_item.plan;
    end
  end

`ifndef SYNTHESIS
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !(in_item.data && in_item.end_fail));
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> phase <= last_phase);
  a_first_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && in_item.first |-> phase == '0 && !first_owed);
  a_full_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && in_item.data && !in_item.last_good |-> 32'(in_item.nllr) == NVAL);
  a_whole_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && in_item.last_good |->
                   32'(total) == 32'(count_c) * (32'(in_item.plan.rep_code) + 1));
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && out_item.data |-> out_item.count != '0 && 32'(out_item.count) <= NVAL);
  a_end_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
                   run && in_valid && (in_item.end_fail || in_item.last_good) |=> phase == '0);
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !run |=> $stable(
      out_valid
  ) && $stable(
      phase
  ));
`endif

endmodule
