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
    input  logic        [           REQ_USER_W-1:0] s_tuser,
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
  alf_rr_raw_t                  item;
  logic                         comb_valid;
  alf_rr_item_t                 comb_item;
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

  // Table fields of a request beyond its ID, queue and tag
  typedef struct packed {
    logic [ROB_W-1:0] rob_idx;
    logic [1:0]       engine;
    logic             harq;
  } entry_t;

  logic                                     job_fire;
  entry_t                                   job_entry;
  logic                                     plan_valid;
  alf_rr_plan_t                             plan_out;
  alf_rr_plan_t                             entry_plan     [RR_ENTRIES];
  logic         [            RR_SLOT_W-1:0] alloc_slot;
  logic         [            RR_SLOT_W-1:0] fill_slot;
  logic                                     item_first;
  logic                                     item_data;
  logic                                     item_last_good;
  logic                                     item_end_fail;
  logic         [                      7:0] item_status;
  logic         [LLR_PER_BEAT*LLR_IN_W-1:0] item_beat;
  logic         [               NLLR_W-1:0] item_count;
  logic         [            RR_SLOT_W-1:0] item_slot;
  logic                                     ret_valid;
  logic                                     ret_ready;
  logic         [                      7:0] ret_status;
  logic         [              QUEUE_W-1:0] ret_qid;
  entry_t                                   ret_entry;
  logic         [     $bits(alf_job_t)-1:0] job_rdata;

  assign job_fire = job_valid && job_ready;
  assign job_entry = '{
          rob_idx: job.rob_idx,
          engine: job.engine,
          harq: job.harq_combine || job.harq_store
      };

  // Length plan, filled into the table once it is ready
  alf_rr_plan u_plan (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_fire),
      .in_k     (job.k),
      .in_rate  (job.rate),
      .in_scale (job.llr_scale),
      .out_valid(plan_valid),
      .out_plan (plan_out)
  );

  always_ff @(posedge clk) begin
    if (plan_valid) entry_plan[fill_slot] <= plan_out;
  end

  // Request table and packet matching
  alf_stream_match #(
      .ENTRIES(RR_ENTRIES),
      .DATA_W (LLR_PER_BEAT * LLR_IN_W),
      .ITEMS  (LLR_PER_BEAT),
      .LEN_W  (TX_LEN_W),
      .ENTRY_T(entry_t),
      .REQ_T  (alf_in_req_t)
  ) u_match (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_fire),
      .job_qid       (job.qid),
      .job_tag       (job.tag),
      .job_entry     (job_entry),
      .job_room      (job_ready),
      .entries_used  (),
      .alloc_slot    (alloc_slot),
      .fill_valid    (plan_valid),
      .fill_len      (plan_out.tx_len),
      .fill_slot     (fill_slot),
      .epoch         (epoch),
      .input_timeout (input_timeout),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req           (req),
      .s_tdata       (s_tdata),
      .s_tkeep       (s_tkeep),
      .s_tlast       (s_tlast),
      .s_tuser       (s_tuser),
      .s_tvalid      (s_tvalid),
      .s_tready      (s_tready),
      .run           (run && job_room),
      .item_valid    (item_valid),
      .item_first    (item_first),
      .item_data     (item_data),
      .item_last_good(item_last_good),
      .item_end_fail (item_end_fail),
      .item_status   (item_status),
      .item_beat     (item_beat),
      .item_count    (item_count),
      .item_slot     (item_slot),
      .item_entry    (),
      .ret_valid     (ret_valid),
      .ret_ready     (ret_ready),
      .ret_status    (ret_status),
      .ret_qid       (ret_qid),
      .ret_entry     (ret_entry),
      .drop_event    (drop_event)
  );

  // Item to the repetition combiner
  always_comb begin
    item.llr = item_beat;
    item.nllr = item_count;
    item.first = item_first;
    item.data = item_data;
    item.last_good = item_last_good;
    item.end_fail = item_end_fail;
    case (item_status)
      ST_INPUT_LABEL:   item.code = RET_LABEL;
      ST_INPUT_SHORT:   item.code = RET_SHORT;
      ST_INPUT_LONG:    item.code = RET_LONG;
      ST_INPUT_TIMEOUT: item.code = RET_TIMEOUT;
      default:          item.code = RET_GOOD;
    endcase
    item.plan = entry_plan[item_slot];
  end

  // Job of the packet owner, read when its first item leaves
  alf_ram_1r1w #(
      .WIDTH($bits(alf_job_t)),
      .DEPTH(RR_ENTRIES)
  ) u_job_ram (
      .clk  (clk),
      .re   (item_valid && item_first),
      .raddr(item_slot),
      .rdata(job_rdata),
      .we   (job_fire),
      .waddr(alloc_slot),
      .wdata(job)
  );

  assign job_pushed = alf_job_t'(job_rdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_push <= 1'b0;
    else job_push <= item_valid && item_first;
  end

  // Report input failures of jobs without HARQ flags, as alf_harq reports the others
  assign rep_valid = ret_valid && (ret_status != ST_OK) && !ret_entry.harq;
  assign ret_ready = !rep_valid || rep_ready;
  always_comb begin
    rep = '0;
    rep.qid = ret_qid;
    rep.rob_idx = ret_entry.rob_idx;
    rep.engine = ret_entry.engine;
    rep.engine_valid = 1'b1;
    rep.status = ret_status;
  end

  // Add runs of REP LLRs, REP beats into one
  alf_rr_rep u_rep (
      .clk      (clk),
      .rst_n    (rst_n),
      .run      (run),
      .in_valid (item_valid),
      .in_item  (item),
      .out_valid(comb_valid),
      .out_item (comb_item)
  );

  // Scale, depuncture and align
  alf_rr_depunct u_depunct (
      .clk      (clk),
      .rst_n    (rst_n),
      .run      (run),
      .in_valid (comb_valid),
      .in_item  (comb_item),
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
