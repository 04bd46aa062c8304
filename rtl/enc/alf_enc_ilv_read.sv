// Encoder interleaved read, 32 steps per cycle

module alf_enc_ilv_read
  import alf_pkg::*;
  import alf_enc_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int WORDS = CFG.k_max / BIT_BEAT_W,
    localparam int WORD_W = $clog2(WORDS)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  alf_enc_ilv_t [ NUM_BUFS-1:0]                     tables,
    input  logic         [ NUM_BUFS-1:0][  CHUNK_W-1:0]      chunks,
    input  logic                                             issue_valid,
    input  logic                                             issue_first,
    input  logic         [    BUF_W-1:0]                     issue_buf,
    output logic                                             read_valid,
    output logic         [    BUF_W-1:0]                     read_buf,
    output logic         [ENC_BANKS-1:0][   WORD_W-1:0]      read_addr,
    input  logic         [ NUM_BUFS-1:0][ENC_BANKS-1:0][1:0] read_data,
    output logic                                             bits_valid,
    output logic         [ENC_STEPS-1:0]                     bits
);

  logic [  CHUNK_W-1:0]                 chunk_base;
  logic [  CHUNK_W-1:0]                 base;
  logic [  CHUNK_W-1:0]                 base_sum;
  logic [  CHUNK_W-1:0]                 rows;
  logic [ENC_BANKS-1:0][     ROW_W-1:0] issue_offset;
  logic [    ROW_W-1:0]                 issue_step;
  logic [ENC_BANKS-1:0][   CHUNK_W-1:0] bank_row;
  logic [ENC_BANKS-1:0]                 read_odd;
  logic                                 data_valid;
  logic [    BUF_W-1:0]                 data_buf;
  logic [ENC_BANKS-1:0]                 data_odd;
  logic [ENC_BANKS-1:0]                 bank_bit;
  logic [ENC_STEPS-1:0][BANK_SEL_W-1:0] data_step_bank;

  // Row of every bank for this chunk: (h(b) + B(c)) mod (K/32)
  assign issue_offset = tables[issue_buf].row_offset;
  assign issue_step = tables[issue_buf].row_step;
  assign rows = chunks[issue_buf];
  assign base = issue_first ? '0 : chunk_base;
  always_comb begin
    for (int b = 0; b < ENC_BANKS; b++) begin
      bank_row[b] = CHUNK_W'(issue_offset[b]) + base;
      if (bank_row[b] >= rows) bank_row[b] = bank_row[b] - rows;
    end
    base_sum = base + CHUNK_W'(issue_step);
    if (base_sum >= rows) base_sum = base_sum - rows;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      data_valid <= 1'b0;
      bits_valid <= 1'b0;
    end else begin
      read_valid <= issue_valid;
      data_valid <= read_valid;
      bits_valid <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      chunk_base <= base_sum;
      read_buf   <= issue_buf;
      for (int b = 0; b < ENC_BANKS; b++) begin
        read_addr[b] <= WORD_W'(bank_row[b] >> 1);
        read_odd[b]  <= bank_row[b][0];
      end
    end
    data_buf <= read_buf;
    data_odd <= read_odd;
  end

  // Put the bank bits into step order
  assign data_step_bank = tables[data_buf].step_bank;
  always_comb begin
    for (int b = 0; b < ENC_BANKS; b++) bank_bit[b] = read_data[data_buf][b][data_odd[b]];
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < ENC_STEPS; t++) bits[t] <= bank_bit[data_step_bank[t]];
  end

`ifndef SYNTHESIS
  a_rows_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_valid |-> rows >= CHUNK_W'(K_MIN / ENC_STEPS) && 32'(rows) <= CFG.k_max / ENC_STEPS);
  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> CHUNK_W'(issue_step) < rows);
`endif

endmodule
