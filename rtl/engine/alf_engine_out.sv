// Engine result and hard-decision output

module alf_engine_out
  import alf_pkg::*;
  import alf_engine_pkg::*;
#(
    parameter int REC_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Finished blocks from the controller
    input  logic     rec_valid,
    input  eng_rec_t rec_in,
    output logic     rec_space,

    // Reader of the hard-decision store
    output logic           out_init,
    output logic           out_buf,
    output logic [K_W-1:0] out_quads,
    output logic           out_adv,
    input  logic           out_grant,
    input  logic           out_data_valid,
    input  logic [   63:0] out_data,

    // Buffer handed back once read
    output logic hd_release,
    output logic hd_release_buf,

    // Packer side
    output logic         res_valid,
    input  logic         res_ready,
    output alf_dec_res_t res,
    output logic         hd_valid,
    input  logic         hd_ready,
    output alf_hd_beat_t hd
);

  localparam int CFG_WAIT = 2;
  localparam int BEAT_SLOTS = 4;

  typedef enum logic [2:0] {
    O_IDLE,
    O_CFG,
    O_RES,
    O_START,
    O_STREAM
  } out_state_e;

  out_state_e state;
  eng_rec_t head;
  logic head_valid;
  logic head_pop;
  logic [$clog2(REC_DEPTH+1)-1:0] rec_count;
  logic rec_in_ready;

  logic [$clog2(CFG_WAIT+1)-1:0] cfg_age;
  logic crc_cfg_load;
  logic crc_cfg_ready;
  logic crc_start;
  logic crc_data_valid;
  logic crc_data_last;
  logic crc_result_valid;
  logic crc_result_pass;
  logic has_crc;

  logic [K_W-1:0] issue_left;
  logic [K_W-1:0] arrive_left;
  logic status_known;
  logic [7:0] final_status;

  logic [BEAT_SLOTS-1:0][63:0] beat_data;
  logic [BEAT_SLOTS-1:0] beat_last;
  logic [1:0] beat_rd_ptr;
  logic [1:0] beat_wr_ptr;
  logic [1:0] grant_q;
  logic [2:0] beat_count;
  logic beat_push;
  logic beat_pop;
  logic arrive_last;

  // Finished blocks in order
  alf_fifo #(
      .T(eng_rec_t),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_valid),
      .in_ready (rec_in_ready),
      .in_data  (rec_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (rec_count)
  );

  assign rec_space = (32'(rec_count) < REC_DEPTH);
  assign has_crc   = (head.job.crc_len != '0);

  // Block sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= O_IDLE;
      cfg_age <= '0;
      issue_left <= '0;
      arrive_left <= '0;
      status_known <= 1'b0;
      final_status <= '0;
    end else begin
      if (crc_cfg_load) cfg_age <= '0;
      else if (32'(cfg_age) < CFG_WAIT) cfg_age <= cfg_age + 1'b1;

      case (state)
        O_IDLE: begin
          if (head_valid) state <= (head.decoded && has_crc) ? O_CFG : O_RES;
        end
        O_CFG: begin
          if (32'(cfg_age) >= CFG_WAIT && crc_cfg_ready) state <= O_RES;
        end
        O_RES: begin
          if (res_ready) state <= head.decoded ? O_START : O_IDLE;
        end
        O_START: begin
          state <= O_STREAM;
          issue_left <= head.beats;
          arrive_left <= head.beats;
          status_known <= !has_crc;
          final_status <= has_crc ? ST_CRC_FAIL : ST_NO_CRC;
        end
        O_STREAM: begin
          if (out_grant) issue_left <= issue_left - K_W'(1);
          if (out_data_valid) arrive_left <= arrive_left - K_W'(1);
          if (crc_result_valid) begin
            status_known <= 1'b1;
            final_status <= crc_result_pass ? ST_OK : ST_CRC_FAIL;
          end
          if (beat_pop && beat_last[beat_rd_ptr]) state <= O_IDLE;
        end
        default: state <= O_IDLE;
      endcase
    end
  end

  assign crc_cfg_load = (state == O_IDLE) && head_valid && head.decoded && has_crc;
  assign head_pop = ((state == O_RES) && res_ready && !head.decoded) ||
      ((state == O_STREAM) && beat_pop && beat_last[beat_rd_ptr]);

  // Result
  assign res_valid = (state == O_RES);
  always_comb begin
    res = '0;
    res.job = head.job;
    res.decoded = head.decoded;
    res.status = head.status;
    res.iterations = head.iterations;
  end

  // Reader requests, with room for every beat in flight
  assign out_init = (state == O_START);
  assign out_buf = head.hd_buf;
  assign out_quads = head.quads;
  assign out_adv = (state == O_STREAM) && (issue_left != '0) &&
      ((32'(beat_count) + 32'(grant_q[0]) + 32'(grant_q[1]) - 32'(beat_pop)) < BEAT_SLOTS);

  // Beat buffer
  assign arrive_last = (arrive_left == K_W'(1));
  assign beat_push = out_data_valid;
  assign beat_pop = hd_valid && hd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_rd_ptr <= '0;
      beat_wr_ptr <= '0;
      grant_q <= '0;
      beat_count <= '0;
      beat_last <= '0;
    end else begin
      if (beat_push) begin
        beat_wr_ptr <= beat_wr_ptr + 2'd1;
        beat_last[beat_wr_ptr] <= arrive_last;
      end
      if (beat_pop) beat_rd_ptr <= beat_rd_ptr + 2'd1;
      grant_q <= {grant_q[0], out_grant};
      beat_count <= beat_count + 3'(beat_push) - 3'(beat_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_push) beat_data[beat_wr_ptr] <= out_data;
  end

  // Hold the last beat until its CRC result is in
  assign hd_valid = (state == O_STREAM) && (beat_count != '0) &&
      (!beat_last[beat_rd_ptr] || status_known);
  assign hd.data = beat_data[beat_rd_ptr];
  assign hd.last = beat_last[beat_rd_ptr];
  assign hd.status = beat_last[beat_rd_ptr] ? final_status : 8'd0;

  assign hd_release = (state == O_STREAM) && beat_pop && beat_last[beat_rd_ptr];
  assign hd_release_buf = head.hd_buf;

  // CRC over the streamed decisions
  assign crc_start = (state == O_START) && has_crc;
  assign crc_data_valid = out_data_valid && has_crc;
  assign crc_data_last = arrive_last;

  alf_crc_par u_crc (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_load    (crc_cfg_load),
      .poly        (head.job.crc_poly),
      .len         (head.job.crc_len),
      .cfg_ready   (crc_cfg_ready),
      .start       (crc_start),
      .data_valid  (crc_data_valid),
      .data        (out_data),
      .data_last   (crc_data_last),
      .result_valid(crc_result_valid),
      .result_pass (crc_result_pass)
  );

`ifndef SYNTHESIS
  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (res_valid && !res_ready) |=> (res_valid && $stable(
      res
  )))
  else $error("alf_engine_out: res withdrawn or changed");

  a_hd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hd_valid && !hd_ready) |=> (hd_valid && $stable(
      hd
  )))
  else $error("alf_engine_out: hd beat withdrawn or changed");

  a_rec_push :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec_in_ready)
  else $error("alf_engine_out: result record dropped");

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_push |-> (beat_count != 3'(BEAT_SLOTS) || beat_pop))
  else $error("alf_engine_out: beat buffer overrun");

  a_no_beats_after_failure :
  assert property (@(posedge clk) disable iff (!rst_n)
    (res_valid && res_ready && !res.decoded) |=> !hd_valid)
  else $error("alf_engine_out: beats after a failed block");
`endif

endmodule
