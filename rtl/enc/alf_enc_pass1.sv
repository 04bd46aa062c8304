// Encoder pass 1 of the second constituent

module alf_enc_pass1
  import alf_pkg::*;
  import alf_enc_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int WORDS = CFG.k_max / BIT_BEAT_W,
    localparam int WORD_W = $clog2(WORDS)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             start_valid,
    output logic                                             start_ready,
    input  logic         [    BUF_W-1:0]                     start_buf,
    input  alf_enc_ilv_t [ NUM_BUFS-1:0]                     tables,
    input  logic         [ NUM_BUFS-1:0][  CHUNK_W-1:0]      chunks,
    input  logic         [ NUM_BUFS-1:0]                     duo,
    output logic                                             read_valid,
    output logic         [    BUF_W-1:0]                     read_buf,
    output logic         [ENC_BANKS-1:0][   WORD_W-1:0]      read_addr,
    input  logic         [ NUM_BUFS-1:0][ENC_BANKS-1:0][1:0] read_data,
    output logic                                             done_valid,
    output logic         [    BUF_W-1:0]                     done_buf,
    output logic         [TRELLIS_W-1:0]                     done_state
);

  localparam int READ_LAT = 3;

  logic                            active;
  logic [    BUF_W-1:0]            buf_id;
  logic                            job_duo;
  logic [  CHUNK_W-1:0]            chunk;
  logic                            issue_valid;
  logic                            issue_first;
  logic                            issue_last;
  logic [ READ_LAT-1:0]            first_pipe;
  logic [ READ_LAT-1:0]            last_pipe;
  logic [ READ_LAT-1:0][BUF_W-1:0] buf_pipe;
  logic [ READ_LAT-1:0]            duo_pipe;
  logic                            bits_valid;
  logic [ENC_STEPS-1:0]            bits;
  logic [TRELLIS_W-1:0]            state;
  logic [TRELLIS_W-1:0]            state_in;
  logic [TRELLIS_W-1:0]            state_next;

  // Issue one chunk per cycle
  assign start_ready = !active || issue_last;
  assign issue_valid = active;
  assign issue_first = (chunk == '0);
  assign issue_last  = active && (chunk == chunks[buf_id] - CHUNK_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      buf_id <= '0;
      chunk  <= '0;
    end else begin
      if (start_valid && start_ready) begin
        active <= 1'b1;
        buf_id <= start_buf;
        chunk  <= '0;
      end else if (issue_last) begin
        active <= 1'b0;
      end else if (active) begin
        chunk <= chunk + CHUNK_W'(1);
      end
    end
  end

  // Code of the job being issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_duo <= 1'b0;
    else if (start_valid && start_ready) job_duo <= duo[start_buf];
  end

  alf_enc_ilv_read #(
      .CFG(CFG)
  ) u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .tables     (tables),
      .chunks     (chunks),
      .issue_valid(issue_valid),
      .issue_first(issue_first),
      .issue_buf  (buf_id),
      .read_valid (read_valid),
      .read_buf   (read_buf),
      .read_addr  (read_addr),
      .read_data  (read_data),
      .bits_valid (bits_valid),
      .bits       (bits)
  );

  // Chunk marks beside the read pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pipe <= '0;
      last_pipe  <= '0;
      buf_pipe   <= '0;
      duo_pipe   <= '0;
    end else begin
      first_pipe <= {first_pipe[READ_LAT-2:0], issue_first};
      last_pipe  <= {last_pipe[READ_LAT-2:0], issue_last};
      buf_pipe   <= {buf_pipe[READ_LAT-2:0], buf_id};
      duo_pipe   <= {duo_pipe[READ_LAT-2:0], job_duo};
    end
  end

  // Final state from state zero
  assign state_in = first_pipe[READ_LAT-1] ? '0 : state;

  alf_enc_jump #(
      .STEPS(ENC_STEPS)
  ) u_jump (
      .duo       (duo_pipe[READ_LAT-1]),
      .state     (state_in),
      .u         (bits),
      .next_state(state_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '0;
      done_valid <= 1'b0;
      done_buf <= '0;
    end else begin
      done_valid <= bits_valid && last_pipe[READ_LAT-1];
      if (bits_valid) begin
        state <= state_next;
        done_buf <= buf_pipe[READ_LAT-1];
      end
    end
  end

  assign done_state = state;

`ifndef SYNTHESIS
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid);
  a_chunks_known :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> chunks[buf_id] != '0);
`endif

endmodule
