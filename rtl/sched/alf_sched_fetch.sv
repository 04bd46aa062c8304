// Descriptor fetch and prefetch slots

module alf_sched_fetch
  import alf_pkg::*;
  import alf_sched_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    parameter type mem_req_t = alf_mem_req_t,
    parameter type mem_rd_rsp_t = alf_mem_rd_rsp_t
) (
    input  logic                                  clk,
    // Assertions use rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                                  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic [NUM_QUEUES-1:0]                 enable,
    input  logic [NUM_QUEUES-1:0][AXI_ADDR_W-1:0] dq_base,
    input  logic [NUM_QUEUES-1:0][           3:0] dq_log2,
    input  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] dq_prod,
    output logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] dq_cons,
    output logic [NUM_QUEUES-1:0]                 busy,

    output logic        rd_req_valid,
    input  logic        rd_req_ready,
    output mem_req_t    rd_req,
    input  logic        rd_rsp_valid,
    output logic        rd_rsp_ready,
    input  mem_rd_rsp_t rd_rsp,

    output logic            [NUM_QUEUES-1:0]             cand_valid,
    output alf_sched_slot_t                              cand       [NUM_QUEUES],
    output logic            [NUM_QUEUES-1:0][SLOT_W-1:0] cand_slot,
    input  logic                                         take_valid,
    input  logic            [   QUEUE_W-1:0]             take_queue,
    input  logic                                         done_valid,
    input  logic            [ SLOT_ID_W-1:0]             done_slot,
    input  logic            [  STATUS_W-1:0]             done_status,
    input  logic            [   BOUND_W-1:0]             done_bound,

    output logic            [            NUM_QUEUES-1:0]                 head_valid,
    output logic            [            NUM_QUEUES-1:0]                 head_good,
    output logic            [            NUM_QUEUES-1:0][    SLOT_W-1:0] head_slot,
    output logic            [            NUM_QUEUES-1:0][  STATUS_W-1:0] head_status,
    output logic            [            NUM_QUEUES-1:0][   BOUND_W-1:0] head_bound,
    output logic            [            NUM_QUEUES-1:0][RING_IDX_W-1:0] head_index,
    output alf_sched_harq_t                                              head_harq  [NUM_QUEUES],
    input  logic                                                         pop_valid,
    input  logic            [               QUEUE_W-1:0]                 pop_queue,
    input  logic                                                         desc_re,
    input  logic            [             SLOT_ID_W-1:0]                 desc_raddr,
    output alf_sched_desc_t                                              pop_desc,
    output logic                                                         pop_store,
    output logic            [AXI_ADDR_W-1:HARQ_ADDR_LSB]                 pop_dst
);

  localparam int COUNT_SLOT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int OUTSTANDING = NUM_SLOTS;
  localparam logic [DESC_K_W-1:0] K_MAX = DESC_K_W'(CFG.k_max);

  typedef struct packed {
    logic [QUEUE_W-1:0] qid;
    logic [SLOT_W-1:0]  slot;
  } read_tag_t;

  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] fetch_idx;
  logic [NUM_QUEUES-1:0][AXI_ADDR_W-1:0] fetch_addr;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] alloc_ptr;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] check_ptr;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] disp_ptr;
  logic [NUM_QUEUES-1:0][COUNT_SLOT_W-1:0] alloc_count;
  logic [NUM_QUEUES-1:0][RING_IDX_W-1:0] dq_mask;

  logic [NUM_SLOTS-1:0] slot_fetched;
  logic [NUM_SLOTS-1:0] slot_taken;
  logic [NUM_SLOTS-1:0] slot_checked;
  logic [NUM_SLOTS-1:0] slot_good;
  alf_sched_slot_t slot_info[NUM_SLOTS];
  logic [NUM_SLOTS-1:0][RING_IDX_W-1:0] slot_index;
  logic [NUM_SLOTS-1:0][STATUS_W-1:0] slot_status;
  logic [NUM_SLOTS-1:0][BOUND_W-1:0] slot_bound;
  alf_sched_harq_t slot_harq[NUM_SLOTS];

  logic [NUM_QUEUES-1:0] can_issue;
  logic issue;
  logic [QUEUE_W-1:0] issue_queue;
  read_tag_t req_tag;
  logic req_ready_out;

  logic tag_in_ready;
  logic tag_out_valid;
  read_tag_t rsp_tag;
  logic [$clog2(OUTSTANDING+1)-1:0] tag_count;
  logic rsp_accept;

  alf_desc_t rsp_desc;
  logic rsp_reserved;
  logic rsp_decode;
  logic rsp_encode;
  logic rsp_decode_bad;
  logic rsp_encode_bad;
  logic rsp_desc_bad;
  logic rsp_k_bad;
  logic [STATUS_W-1:0] rsp_status;

  logic stage_valid;
  logic [SLOT_ID_W-1:0] stage_slot;
  alf_sched_slot_t stage_info;
  alf_sched_desc_t stage_desc;
  alf_sched_harq_t stage_harq;

  logic [SLOT_ID_W-1:0] pop_slot;
  logic [$bits(alf_sched_desc_t)-1:0] desc_rdata;

  function automatic logic multiple_of_7(logic [DESC_K_W-1:0] value);
    logic [5:0] first;
    logic [3:0] second;
    logic [3:0] third;
    first = 6'(value[2:0]) + 6'(value[5:3]) + 6'(value[8:6]) + 6'(value[11:9]) +
        6'(value[14:12]) + 6'(value[15]);
    second = 4'(first[2:0]) + 4'(first[5:3]);
    third = 4'(second[2:0]) + 4'(second[3]);
    return (third == 4'd0) || (third == 4'd7);
  endfunction

  // Ring masks and next read addresses
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) dq_mask[q] = ring_mask(dq_log2[q]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_addr <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        fetch_addr[q] <= dq_base[q] + AXI_ADDR_W'({fetch_idx[q] & dq_mask[q], 6'b0});
      end
    end
  end

  // Pick a queue to read
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      can_issue[q] = enable[q] && ((fetch_idx[q] & dq_mask[q]) != (dq_prod[q] & dq_mask[q])) &&
          (alloc_count[q] < COUNT_SLOT_W'(PREFETCH_DEPTH));
    end
    issue_queue = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (can_issue[q]) issue_queue = QUEUE_W'(q);
    end
    issue = !rd_req_valid && (|can_issue) && tag_in_ready;
  end

  // Read request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid <= 1'b0;
      rd_req <= '0;
      req_tag <= '0;
    end else if (issue) begin
      rd_req_valid <= 1'b1;
      rd_req.addr  <= fetch_addr[issue_queue];
      rd_req.beats <= MAX_BEATS_W'(1);
      req_tag.qid  <= issue_queue;
      req_tag.slot <= alloc_ptr[issue_queue];
    end else if (rd_req_ready) begin
      rd_req_valid <= 1'b0;
    end
  end

  // Outstanding reads in request order
  alf_fifo #(
      .T    (read_tag_t),
      .DEPTH(OUTSTANDING)
  ) u_read_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_req_valid && rd_req_ready),
      .in_ready (tag_in_ready),
      .in_data  (req_tag),
      .out_valid(tag_out_valid),
      .out_ready(rsp_accept),
      .out_data (rsp_tag),
      .count    (tag_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_ready_out <= 1'b0;
    else req_ready_out <= 1'b1;
  end

  assign rd_rsp_ready = req_ready_out;
  assign rsp_accept   = rd_rsp_valid && rd_rsp_ready;

  // Check fields that need no parameter set
  always_comb begin
    rsp_desc = alf_desc_t'(rd_rsp.data);
    rsp_reserved = (|rsp_desc.reserved_hi) || (|rsp_desc.reserved_0c) ||
        (|rsp_desc.reserved_0b) || (|rsp_desc.reserved_04) || rsp_desc.reserved_04b;
    rsp_decode = (rsp_desc.op == OP_DECODE);
    rsp_encode = (rsp_desc.op == OP_ENCODE);
    rsp_decode_bad = (rsp_desc.max_iter == '0) || (rsp_desc.max_iter > ITER_W'(MAX_ITER)) ||
        (rsp_desc.out_addr[5:0] != '0) ||
        (rsp_desc.harq_combine && (rsp_desc.harq_src_addr[5:0] != '0)) ||
        (rsp_desc.harq_store && (rsp_desc.harq_dst_addr[5:0] != '0)) ||
        (rsp_desc.harq_combine && rsp_desc.harq_store &&
         (rsp_desc.harq_src_addr == rsp_desc.harq_dst_addr));
    rsp_encode_bad = rsp_desc.harq_combine || rsp_desc.harq_store || rsp_desc.harq_fmt;
    rsp_desc_bad = !(rsp_decode || rsp_encode) || rsp_reserved ||
        (rsp_decode && rsp_decode_bad) || (rsp_encode && rsp_encode_bad);
    rsp_k_bad = (rsp_desc.k[6:0] != '0) || (rsp_desc.k < DESC_K_W'(K_MIN)) ||
        (rsp_desc.k > K_MAX) || multiple_of_7(rsp_desc.k);
    if (rd_rsp.err) rsp_status = ST_BUS_ERROR;
    else if (rsp_desc_bad) rsp_status = ST_DESC_INVALID;
    else if (rsp_k_bad) rsp_status = ST_K_INVALID;
    else rsp_status = ST_OK;
  end

  // Register the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_slot  <= '0;
      stage_info  <= '0;
      stage_desc  <= '0;
      stage_harq  <= '0;
    end else begin
      stage_valid <= rsp_accept;
      if (rsp_accept) begin
        stage_slot <= {rsp_tag.qid, rsp_tag.slot};
        stage_info.pset <= rsp_desc.pset;
        stage_info.rate <= rsp_desc.rate;
        stage_info.k <= rd_rsp.err ? '0 : rsp_desc.k;
        stage_info.max_iter <= rsp_desc.max_iter;
        stage_info.status <= rsp_status;
        if (rd_rsp.err) begin
          stage_desc <= '0;
          stage_harq <= '0;
        end else begin
          stage_harq.encode <= rsp_encode;
          stage_harq.combine <= rsp_desc.harq_combine;
          stage_harq.store <= rsp_desc.harq_store;
          stage_harq.src <= rsp_desc.harq_src_addr[AXI_ADDR_W-1:HARQ_ADDR_LSB];
          stage_harq.dst <= rsp_desc.harq_dst_addr[AXI_ADDR_W-1:HARQ_ADDR_LSB];
          stage_desc.tag <= rsp_desc.tag;
          stage_desc.pset <= rsp_desc.pset;
          stage_desc.k <= rsp_desc.k;
          stage_desc.llr_scale <= rsp_desc.llr_scale;
          stage_desc.et_en <= rsp_desc.et_en;
          stage_desc.max_iter <= rsp_desc.max_iter;
          stage_desc.harq_combine <= rsp_desc.harq_combine;
          stage_desc.harq_store <= rsp_desc.harq_store;
          // Drop the format of a job that stores nothing, as it is ignored
          stage_desc.harq_fmt <= rsp_desc.harq_fmt && rsp_desc.harq_store;
          stage_desc.out_addr <= rsp_desc.out_addr;
          stage_desc.harq_src_addr <= rsp_desc.harq_src_addr;
          stage_desc.harq_dst_addr <= rsp_desc.harq_dst_addr;
        end
      end
    end
  end

  // Descriptor store, one entry per slot
  assign pop_slot = {pop_queue, disp_ptr[pop_queue]};

  alf_ram_1r1w #(
      .WIDTH($bits(alf_sched_desc_t)),
      .DEPTH(NUM_SLOTS)
  ) u_desc_ram (
      .clk  (clk),
      .re   (desc_re),
      .raddr(desc_raddr),
      .rdata(desc_rdata),
      .we   (stage_valid),
      .waddr(stage_slot),
      .wdata(stage_desc)
  );

  assign pop_desc = alf_sched_desc_t'(desc_rdata);

  // HARQ fields of the slot being read, from the flops
  assign pop_store = slot_harq[desc_raddr].store;
  assign pop_dst   = slot_harq[desc_raddr].dst;

  // Ring pointers and slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_idx <= '0;
      dq_cons <= '0;
      alloc_ptr <= '0;
      check_ptr <= '0;
      disp_ptr <= '0;
      alloc_count <= '0;
      slot_fetched <= '0;
      slot_taken <= '0;
      slot_checked <= '0;
      slot_good <= '0;
      slot_status <= '0;
      slot_bound <= '0;
      slot_index <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_info[s] <= '0;
        slot_harq[s] <= '0;
      end
    end else begin
      // Allocate a slot at issue
      if (issue) begin
        fetch_idx[issue_queue] <= (fetch_idx[issue_queue] + RING_IDX_W'(1)) & dq_mask[issue_queue];
        alloc_ptr[issue_queue] <= alloc_ptr[issue_queue] + SLOT_W'(1);
        slot_index[{
          issue_queue, alloc_ptr[issue_queue]
        }] <= fetch_idx[issue_queue] & dq_mask[issue_queue];
      end

      // Advance the consumer index as the read returns
      if (rsp_accept) begin
        dq_cons[rsp_tag.qid] <= (dq_cons[rsp_tag.qid] + RING_IDX_W'(1)) & dq_mask[rsp_tag.qid];
      end

      // Fill the slot one cycle later
      if (stage_valid) begin
        slot_fetched[stage_slot] <= 1'b1;
        slot_info[stage_slot].pset <= stage_info.pset;
        slot_info[stage_slot].rate <= stage_info.rate;
        slot_info[stage_slot].k <= stage_info.k;
        slot_info[stage_slot].max_iter <= stage_info.max_iter;
        slot_info[stage_slot].status <= stage_info.status;
        slot_harq[stage_slot] <= stage_harq;
      end

      // Hand the slot to the checker
      if (take_valid) begin
        slot_taken[{take_queue, check_ptr[take_queue]}] <= 1'b1;
        check_ptr[take_queue] <= check_ptr[take_queue] + SLOT_W'(1);
      end

      // Record the check result
      if (done_valid) begin
        slot_checked[done_slot] <= 1'b1;
        slot_good[done_slot]    <= (done_status == ST_OK);
        slot_status[done_slot]  <= done_status;
        slot_bound[done_slot]   <= done_bound;
      end

      // Free the slot at dispatch
      if (pop_valid) begin
        slot_fetched[pop_slot] <= 1'b0;
        slot_taken[pop_slot] <= 1'b0;
        slot_checked[pop_slot] <= 1'b0;
        disp_ptr[pop_queue] <= disp_ptr[pop_queue] + SLOT_W'(1);
      end

      // Count slots in use
      for (int q = 0; q < NUM_QUEUES; q++) begin
        alloc_count[q] <= alloc_count[q] + COUNT_SLOT_W'(issue && (issue_queue == QUEUE_W'(q))) -
            COUNT_SLOT_W'(pop_valid && (pop_queue == QUEUE_W'(q)));
      end
    end
  end

  // Checker and dispatch views
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cand_slot[q] = check_ptr[q];
      cand_valid[q] = slot_fetched[{QUEUE_W'(q), check_ptr[q]}] &&
          !slot_taken[{QUEUE_W'(q), check_ptr[q]}];
      cand[q] = slot_info[{QUEUE_W'(q), check_ptr[q]}];
      head_slot[q] = disp_ptr[q];
      head_valid[q] = slot_checked[{QUEUE_W'(q), disp_ptr[q]}];
      head_good[q] = slot_good[{QUEUE_W'(q), disp_ptr[q]}];
      head_status[q] = slot_status[{QUEUE_W'(q), disp_ptr[q]}];
      head_bound[q] = slot_bound[{QUEUE_W'(q), disp_ptr[q]}];
      head_index[q] = slot_index[{QUEUE_W'(q), disp_ptr[q]}];
      head_harq[q] = slot_harq[{QUEUE_W'(q), disp_ptr[q]}];
      busy[q] = (alloc_count[q] != '0);
    end
  end

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ));
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> tag_out_valid)
  else $error("alf_sched_fetch: read response without an outstanding read");
  a_rsp_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> rd_rsp.last);
  a_slot_free_at_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue |-> !slot_fetched[{issue_queue, alloc_ptr[issue_queue]}] &&
                   !slot_checked[{issue_queue, alloc_ptr[issue_queue]}]);
  a_fill_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> !slot_fetched[stage_slot]);
  a_take_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> cand_valid[take_queue]);
  a_done_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_valid |-> slot_taken[done_slot] && !slot_checked[done_slot]);
  a_pop_checked :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> head_valid[pop_queue]);
  a_read_not_refilled :
  assert property (@(posedge clk) disable iff (!rst_n) desc_re |-> !slot_fetched[desc_raddr]);
  a_tags_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(tag_count) <= NUM_SLOTS);
  a_encode_no_format :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_accept && rsp_encode && rsp_desc.harq_fmt |-> rsp_status != ST_OK);
  a_format_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid |-> !stage_desc.harq_fmt || stage_desc.harq_store);
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_checks
    a_alloc_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(alloc_count[q]) <= PREFETCH_DEPTH);
    a_idle_pointers :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (alloc_count[q] == '0) |-> (fetch_idx[q] == dq_cons[q]));
    a_head_good :
    assert property (@(posedge clk) disable iff (!rst_n)
                     head_valid[q] |-> head_good[q] == (head_status[q] == ST_OK));
  end
`endif

endmodule
