// Programmable parallel CRC

module alf_crc_par
  import alf_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               cfg_load,
    input  logic [CRC_MAX-1:0] poly,
    input  logic [        4:0] len,
    output logic               cfg_ready,
    input  logic               start,
    input  logic               data_valid,
    input  logic [       63:0] data,
    input  logic               data_last,
    output logic               result_valid,
    output logic               result_pass
);

  localparam int BEAT_W = 64;
  localparam int COUNT_BITS = $clog2(BEAT_W + 1);

  typedef logic [CRC_MAX-1:0] crc_t;

  // The register is kept left-aligned in CRC_MAX bits, so a shorter CRC is the same LFSR with
  // zeros below it. The beat update is R' = B * (d xor R), with R placed MSB first over the first
  // CRC_MAX message bits, and column k of B is the register after 63 - k steps from the
  // polynomial. Only B is stored because the state transition equals its last CRC_MAX columns.
  crc_t aligned_poly;
  crc_t preset;
  logic zero_length;
  crc_t column;
  crc_t [BEAT_W-1:0] inject;
  logic [COUNT_BITS-1:0] steps_left;

  // One serial step with a zero message bit
  function automatic crc_t lfsr_step(crc_t state, crc_t feedback);
    return {state[CRC_MAX-2:0], 1'b0} ^ (state[CRC_MAX-1] ? feedback : '0);
  endfunction

  // Load the configuration and build the matrix one column per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ready   <= 1'b0;
      steps_left  <= '0;
      zero_length <= 1'b1;
    end else if (cfg_load) begin
      cfg_ready   <= 1'b0;
      steps_left  <= COUNT_BITS'(BEAT_W);
      zero_length <= (len == 5'd0);
    end else if (steps_left != '0) begin
      steps_left <= steps_left - 1'b1;
      cfg_ready  <= (steps_left == COUNT_BITS'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_load) begin
      aligned_poly <= crc_t'({poly, CRC_MAX'(0)} >> len);
      preset <= crc_t'({{CRC_MAX{1'b1}}, CRC_MAX'(0)} >> len);
      column <= crc_t'({poly, CRC_MAX'(0)} >> len);
    end else if (steps_left != '0) begin
      column <= lfsr_step(column, aligned_poly);
      inject <= {inject[BEAT_W-2:0], column};
    end
  end

  // Input stage
  logic beat_start;
  logic beat_valid;
  logic beat_last;
  logic [BEAT_W-1:0] beat_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_start <= 1'b0;
      beat_valid <= 1'b0;
      beat_last  <= 1'b0;
    end else begin
      beat_start <= start;
      beat_valid <= data_valid;
      beat_last  <= data_valid && data_last;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) beat_data <= data;
  end

  // Fold the register into the beat and reduce through the matrix
  crc_t crc_reg;
  crc_t crc_next;
  logic [BEAT_W-1:0] folded;

  always_comb begin
    folded = beat_data;
    for (int b = 0; b < CRC_MAX; b++) begin
      folded[b] = beat_data[b] ^ crc_reg[CRC_MAX-1-b];
    end
    crc_next = '0;
    for (int k = 0; k < BEAT_W; k++) begin
      crc_next = crc_next ^ (folded[k] ? inject[k] : '0);
    end
  end

  // A start in the cycle of a final beat presets the register after that beat is checked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_reg <= '0;
      result_valid <= 1'b0;
      result_pass <= 1'b0;
    end else begin
      if (beat_start) crc_reg <= preset;
      else if (beat_valid) crc_reg <= crc_next;
      result_valid <= beat_last;
      if (beat_last) result_pass <= zero_length || (crc_next == '0);
    end
  end

`ifndef SYNTHESIS
  a_len_range :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_load |-> (32'(len) <= CRC_MAX))
  else $error("alf_crc_par: length %0d above %0d", len, CRC_MAX);

  a_data_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> cfg_ready)
  else $error("alf_crc_par: data beat before the configuration is ready");

  a_start_not_mid_message :
  assert property (@(posedge clk) disable iff (!rst_n) start && data_valid |-> data_last)
  else $error("alf_crc_par: start together with a beat that is not the last");

  a_no_load_mid_message :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_load |-> !data_valid)
  else $error("alf_crc_par: configuration load during a message");

  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_load ##1 !cfg_load [* 80] |-> cfg_ready)
  else $error("alf_crc_par: configuration not ready within 80 cycles");

`endif

endmodule
