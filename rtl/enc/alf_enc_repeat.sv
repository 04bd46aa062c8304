// Coded-stream repeater

module alf_enc_repeat
  import alf_pkg::*;
  import alf_enc_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    output logic                           in_ready,
    input  alf_enc_beat_t                  in_beat,
    output logic                           m_tvalid,
    input  logic                           m_tready,
    output logic          [COD_BEAT_W-1:0] m_tdata,
    output logic                           m_tlast,
    output logic          [           7:0] m_count,
    output logic          [     TAG_W-1:0] m_tag,
    output logic          [ CPL_IDX_W-1:0] m_cpl_idx
);

  localparam int WIRINGS = REP_MAX * (REP_MAX + 1) / 2;

  logic [  REP_W-1:0] phase;
  logic               at_final;
  logic [WIRINGS-1:0] wiring_sel;
  logic               fire;

  // Compare with the last port beat that pass 2 worked out, to keep arithmetic off the head path
  assign at_final = (phase == in_beat.last_phase);

  // Pop the FIFO beat with its last port beat
  assign fire = m_tvalid && m_tready;
  assign m_tvalid = in_valid;
  assign in_ready = m_tready && at_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= '0;
    else if (fire) phase <= at_final ? '0 : phase + REP_W'(1);
  end

  // Select one fixed wiring, numbered by REP = q + 1 and port beat r. No wiring is selected
  // while the FIFO is empty, so TDATA is zero and not the FIFO's unreset storage.
  for (genvar q = 0; q < REP_MAX; q++) begin : g_sel_rep
    for (genvar r = 0; r <= q; r++) begin : g_sel_beat
      localparam int INDEX = q * (q + 1) / 2 + r;
      assign wiring_sel[INDEX] = in_valid && (in_beat.rep_code == REP_W'(q)) &&
          (phase == REP_W'(r));
    end
  end

  // Spread the bits, port bit k of beat r from FIFO bit (128r + k) / REP
  for (genvar k = 0; k < COD_BEAT_W; k++) begin : g_spread
    logic [WIRINGS-1:0] terms;
    for (genvar q = 0; q < REP_MAX; q++) begin : g_rep
      for (genvar r = 0; r <= q; r++) begin : g_beat
        localparam int INDEX = q * (q + 1) / 2 + r;
        localparam int SOURCE = (COD_BEAT_W * r + k) / (q + 1);
        assign terms[INDEX] = wiring_sel[INDEX] && in_beat.data[SOURCE];
      end
    end
    assign m_tdata[k] = |terms;
  end

  // Zero the port fields while the FIFO is empty
  assign m_tlast   = in_valid && in_beat.last && at_final;
  assign m_count   = (in_valid && at_final) ? in_beat.count : '0;
  assign m_tag     = in_valid ? in_beat.tag : '0;
  assign m_cpl_idx = in_beat.cpl_idx;

`ifndef SYNTHESIS
  // Count the port beats, bits and TLAST beats of the FIFO beat at the head
  int sent_beats;
  int sent_bits;
  int sent_lasts;
  int beat_bits;
  int expected_bits;

  assign beat_bits = (m_count == '0) ? COD_BEAT_W : int'(m_count);
  assign expected_bits = COD_BEAT_W * int'(in_beat.last_phase) +
      ((in_beat.count == '0) ? COD_BEAT_W : int'(in_beat.count));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_beats <= 0;
      sent_bits  <= 0;
      sent_lasts <= 0;
    end else if (fire) begin
      if (in_ready) begin
        sent_beats <= 0;
        sent_bits  <= 0;
        sent_lasts <= 0;
      end else begin
        sent_beats <= sent_beats + 1;
        sent_bits  <= sent_bits + beat_bits;
        sent_lasts <= sent_lasts + int'(m_tlast);
      end
    end
  end

  a_port_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_tvalid && !m_tready |=> m_tvalid && $stable(
      {m_tdata, m_tlast, m_count, m_tag, m_cpl_idx}
  ));
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid && $stable(
      in_beat
  ));
  a_phase_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> phase == '0);
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid |-> phase <= in_beat.last_phase && in_beat.last_phase <= in_beat.rep_code);
  a_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && !in_beat.last |-> in_beat.count == '0 &&
                   in_beat.last_phase == in_beat.rep_code);
  a_repeated_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid |-> expected_bits <= COD_BEAT_W * (int'(in_beat.rep_code) + 1) &&
                   expected_bits % (int'(in_beat.rep_code) + 1) == 0);
  a_beats_per_fifo_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fire && in_ready |-> sent_beats * COD_BEAT_W < expected_bits &&
                   expected_bits <= (sent_beats + 1) * COD_BEAT_W &&
                   sent_bits + beat_bits == expected_bits);
  a_one_last_per_fifo_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fire && in_ready |-> sent_lasts + int'(m_tlast) == int'(in_beat.last));
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !m_tvalid |-> m_tdata == '0 && !m_tlast && m_count == '0 && m_tag == '0);
  a_full_port_beats :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !at_final |-> m_count == '0);
  a_zero_beyond_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_tvalid && m_count != '0 |-> (m_tdata >> m_count) == '0);
`endif

endmodule
