// Encoder interleaver table setup

module alf_enc_setup
  import alf_pkg::*;
  import alf_enc_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start_valid,
    output logic                              start_ready,
    input  logic         [BUF_W-1:0]          start_buf,
    input  logic                              start_duo,
    input  logic         [  K_W-1:0]          start_k,
    input  logic         [  P_W-1:0]          start_p,
    input  logic         [      3:0][P_W-1:0] start_s,
    output logic                              done_valid,
    output logic         [BUF_W-1:0]          done_buf,
    output alf_enc_ilv_t                      done_table
);

  localparam int SUM_W = K_W + 1;
  localparam int STEP_IDX_W = $clog2(ENC_STEPS);
  localparam int COUPLE_SEL_W = BANK_SEL_W - 1;

  logic                                  busy;
  logic [     BUF_W-1:0]                 buf_id;
  logic                                  duo;
  logic [       K_W-1:0]                 span;
  logic [STEP_IDX_W-1:0]                 last_step;
  logic [       P_W-1:0]                 p;
  logic [           3:0][       P_W-1:0] s;
  logic [STEP_IDX_W-1:0]                 step;
  logic                                  steps_done;
  logic [       K_W-1:0]                 running;
  logic [       ROW_W:0]                 rows;
  logic [       P_W-1:0]                 p_rest;
  logic [ ENC_BANKS-1:0][     ROW_W-1:0] row_offset;
  logic [ ENC_STEPS-1:0][BANK_SEL_W-1:0] step_bank;

  logic [     SUM_W-1:0]                 position_sum;
  logic [       P_W-1:0]                 position;
  logic [     SUM_W-1:0]                 running_sum;
  logic                                  rest_done;

  assign start_ready = !busy;

  // Address of step t and the running sum P*t, modulo K, or K/2 over couples
  assign position_sum = SUM_W'(running) + SUM_W'(s[step[1:0]]);
  assign position = (position_sum >= SUM_W'(span)) ? P_W'(position_sum - SUM_W'(span)) :
      P_W'(position_sum);
  assign running_sum = SUM_W'(running) + SUM_W'(p);
  assign rest_done = (P_W'(p_rest) < P_W'(rows));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done_valid <= 1'b0;
      steps_done <= 1'b0;
    end else begin
      done_valid <= 1'b0;
      if (start_valid && start_ready) begin
        busy <= 1'b1;
        steps_done <= 1'b0;
      end else if (busy) begin
        if (step == last_step) steps_done <= 1'b1;
        if (steps_done && rest_done) begin
          busy <= 1'b0;
          done_valid <= 1'b1;
        end
      end
    end
  end

  // Table build, one step or one couple per cycle
  always_ff @(posedge clk) begin
    if (start_valid && start_ready) begin
      buf_id <= start_buf;
      duo <= start_duo;
      span <= start_duo ? (start_k >> 1) : start_k;
      last_step <= start_duo ? STEP_IDX_W'(ENC_STEPS / 2 - 1) : STEP_IDX_W'(ENC_STEPS - 1);
      p <= start_p;
      s <= start_s;
      step <= '0;
      running <= '0;
      rows <= (ROW_W + 1)'(start_k >> $clog2(ENC_STEPS));
      p_rest <= start_p;
    end else if (busy) begin
      if (!steps_done && duo) begin
        // Couple t sits in the bank pair of pi(t) mod 16, and an even t takes B ahead of A
        step_bank[{step[COUPLE_SEL_W-1:0], 1'b0}] <= {position[COUPLE_SEL_W-1:0], !step[0]};
        step_bank[{step[COUPLE_SEL_W-1:0], 1'b1}] <= {position[COUPLE_SEL_W-1:0], step[0]};
        row_offset[{position[COUPLE_SEL_W-1:0], 1'b0}] <= position[COUPLE_SEL_W+:ROW_W];
        row_offset[{position[COUPLE_SEL_W-1:0], 1'b1}] <= position[COUPLE_SEL_W+:ROW_W];
      end else if (!steps_done) begin
        step_bank[step] <= position[BANK_SEL_W-1:0];
        row_offset[position[BANK_SEL_W-1:0]] <= position[BANK_SEL_W+:ROW_W];
      end
      if (!steps_done) begin
        running <= (running_sum >= SUM_W'(span)) ? K_W'(running_sum - SUM_W'(span)) :
            K_W'(running_sum);
        step <= step + STEP_IDX_W'(1);
      end
      if (!rest_done) p_rest <= p_rest - P_W'(rows);
    end
  end

  assign done_buf = buf_id;
  always_comb begin
    done_table.row_offset = row_offset;
    done_table.step_bank  = step_bank;
    done_table.row_step   = ROW_W'(p_rest);
  end

`ifndef SYNTHESIS
  a_start_order :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && !start_ready |=> start_valid);
  a_k_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start_valid |-> start_k >= K_W'(K_MIN) && 32'(start_p) < 32'(start_k));
  a_duo_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start_valid && start_duo |-> 32'(start_p) < 32'(start_k >> 1) &&
                   32'(start_s[0]) < 32'(start_k >> 1) && 32'(start_s[1]) < 32'(start_k >> 1) &&
                   32'(start_s[2]) < 32'(start_k >> 1) && 32'(start_s[3]) < 32'(start_k >> 1));
`endif

endmodule
