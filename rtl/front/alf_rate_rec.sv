// Rate recovery

module alf_rate_rec
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    job_valid,
    output logic                                    job_ready,
    input  alf_job_t                                job,
    input  logic        [                      7:0] epoch,
    input  logic        [                     23:0] input_timeout,
    output logic                                    req_valid,
    input  logic                                    req_ready,
    output alf_in_req_t                             req,
    input  logic        [LLR_PER_BEAT*LLR_IN_W-1:0] s_tdata,
    input  logic        [         LLR_PER_BEAT-1:0] s_tkeep,
    input  logic                                    s_tlast,
    input  logic        [           2*REQ_ID_W-1:0] s_tuser,
    input  logic                                    s_tvalid,
    output logic                                    s_tready,
    output logic                                    grp_valid,
    input  logic                                    grp_ready,
    output alf_grp_t                                grp,
    output logic                                    rep_valid,
    input  logic                                    rep_ready,
    output alf_report_t                             rep,
    output logic                                    drop_event
);

  import alf_front_pkg::*;

  localparam int OUT_DEPTH = 2;
  localparam int JOB_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int JOB_CNT_W = $clog2(JOB_DEPTH + 1);

  logic                         run;
  logic                         job_room;
  logic                         item_valid;
  alf_rr_item_t                 item;
  logic                         job_push;
  alf_job_t                     job_pushed;
  logic                         entry_valid;
  alf_rr_out_t                  entry_in;
  logic                         out_valid;
  logic                         out_pop;
  alf_rr_out_t                  out_entry;
  logic         [OUT_CNT_W-1:0] out_count;
  logic                         job_valid_out;
  logic                         job_pop;
  alf_job_t                     job_head;
  logic         [JOB_CNT_W-1:0] job_count;
  logic                         job_in_ready;
  logic                         end_phase;
  logic                         show_end;
  logic                         grp_fire;

  // Request table and packet matching
  alf_rr_match #(
      .JOB_T(alf_job_t),
      .REQ_T(alf_in_req_t),
      .REP_T(alf_report_t)
  ) u_match (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
      .epoch        (epoch),
      .input_timeout(input_timeout),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req          (req),
      .s_tdata      (s_tdata),
      .s_tkeep      (s_tkeep),
      .s_tlast      (s_tlast),
      .s_tuser      (s_tuser),
      .s_tvalid     (s_tvalid),
      .s_tready     (s_tready),
      .run          (run),
      .job_room     (job_room),
      .item_valid   (item_valid),
      .item         (item),
      .job_push     (job_push),
      .job_out      (job_pushed),
      .rep_valid    (rep_valid),
      .rep_ready    (rep_ready),
      .rep          (rep),
      .drop_event   (drop_event)
  );

  // Scale, depuncture and align
  alf_rr_depunct u_depunct (
      .clk      (clk),
      .rst_n    (rst_n),
      .run      (run),
      .in_valid (item_valid),
      .in_item  (item),
      .out_valid(entry_valid),
      .out_entry(entry_in)
  );

  // Group queue; the pipeline advances only while it has room
  alf_fifo #(
      .T    (alf_rr_out_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_valid),
      .in_ready (run),
      .in_data  (entry_in),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_entry),
      .count    (out_count)
  );

  // Jobs that own a packet, in packet order
  alf_fifo #(
      .T    (alf_job_t),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (job_in_ready),
      .in_data  (job_pushed),
      .out_valid(job_valid_out),
      .out_ready(job_pop),
      .out_data (job_head),
      .count    (job_count)
  );

  assign job_room  = (32'(job_count) + 32'(job_push)) < JOB_DEPTH;

  // Show a group, then its end mark when the entry carries one
  assign show_end  = !out_entry.has_group || end_phase;
  assign grp_valid = out_valid;
  assign grp_fire  = grp_valid && grp_ready;
  assign out_pop   = grp_fire && (show_end || !out_entry.end_after);
  assign job_pop   = grp_fire && show_end;

  always_comb begin
    grp.end_mark = show_end;
    grp.fail = show_end && out_entry.fail;
    grp.status = (show_end && out_entry.fail) ? retire_status(out_entry.code) : '0;
    grp.pos = show_end ? '0 : out_entry.pos;
    grp.job = job_head;
    if (show_end && !out_entry.fail) begin
      grp.job.clip_count = out_entry.clip_count;
      grp.job.nonzero_count = out_entry.nonzero_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) end_phase <= 1'b0;
    else if (grp_fire) end_phase <= !show_end && out_entry.end_after;
  end

`ifndef SYNTHESIS
  a_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> job_valid_out);
  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_in_ready);
  a_grp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid && !grp_ready |=> grp_valid && $stable(
      grp
  ));
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid);
  a_k_limit :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> 32'(job.k) <= CFG.k_max);
  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(out_count) <= OUT_DEPTH);
`endif

endmodule
