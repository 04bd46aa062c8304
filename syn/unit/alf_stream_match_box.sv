// Stream matcher stand-in for rate recovery timing

module alf_stream_match
  import alf_pkg::*;
#(
    parameter int ENTRIES = 16,
    parameter int DATA_W = LLR_PER_BEAT * LLR_IN_W,
    parameter int ITEMS = LLR_PER_BEAT,
    parameter int LEN_W = 17,
    parameter int LATE_ENTRIES = 4,
    parameter type ENTRY_T = logic,
    parameter type REQ_T = alf_in_req_t,
    localparam int SLOT_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int USED_W = $clog2(ENTRIES + 1),
    localparam int ITEM_CNT_W = $clog2(ITEMS + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    job_valid,
    input  logic   [   QUEUE_W-1:0] job_qid,
    input  logic   [     TAG_W-1:0] job_tag,
    input  ENTRY_T                  job_entry,
    output logic                    job_room,
    output logic   [    USED_W-1:0] entries_used,
    output logic   [    SLOT_W-1:0] alloc_slot,
    input  logic                    fill_valid,
    input  logic   [     LEN_W-1:0] fill_len,
    output logic   [    SLOT_W-1:0] fill_slot,
    input  logic   [           7:0] epoch,
    input  logic   [          23:0] input_timeout,
    output logic                    req_valid,
    input  logic                    req_ready,
    output REQ_T                    req,
    input  logic   [    DATA_W-1:0] s_tdata,
    input  logic   [     ITEMS-1:0] s_tkeep,
    input  logic                    s_tlast,
    input  logic   [REQ_USER_W-1:0] s_tuser,
    input  logic                    s_tvalid,
    output logic                    s_tready,
    input  logic                    run,
    output logic                    item_valid,
    output logic                    item_first,
    output logic                    item_data,
    output logic                    item_last_good,
    output logic                    item_end_fail,
    output logic   [           7:0] item_status,
    output logic   [    DATA_W-1:0] item_beat,
    output logic   [ITEM_CNT_W-1:0] item_count,
    output logic   [    SLOT_W-1:0] item_slot,
    output ENTRY_T                  item_entry,
    output logic                    ret_valid,
    input  logic                    ret_ready,
    output logic   [           7:0] ret_status,
    output logic   [   QUEUE_W-1:0] ret_qid,
    output ENTRY_T                  ret_entry,
    output logic                    drop_event
);

  localparam int IN_W = $bits(
      {
        job_valid,
        job_qid,
        job_tag,
        job_entry,
        fill_valid,
        fill_len,
        epoch,
        input_timeout,
        req_ready,
        s_tdata,
        s_tkeep,
        s_tlast,
        s_tuser,
        s_tvalid,
        run,
        ret_ready
      }
  );
  localparam int OUT_W = $bits(
      {
        job_room,
        entries_used,
        alloc_slot,
        fill_slot,
        req_valid,
        req,
        s_tready,
        item_valid,
        item_first,
        item_data,
        item_last_good,
        item_end_fail,
        item_status,
        item_beat,
        item_count,
        item_slot,
        item_entry,
        ret_valid,
        ret_status,
        ret_qid,
        ret_entry,
        drop_event
      }
  );

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk(clk),
      .in_bits({
        job_valid,
        job_qid,
        job_tag,
        job_entry,
        fill_valid,
        fill_len,
        epoch,
        input_timeout,
        req_ready,
        s_tdata,
        s_tkeep,
        s_tlast,
        s_tuser,
        s_tvalid,
        run,
        ret_ready
      }),
      .out_bits(out_q)
  );

  assign {
    job_room,
    entries_used,
    alloc_slot,
    fill_slot,
    req_valid,
    req,
    s_tready,
    item_valid,
    item_first,
    item_data,
    item_last_good,
    item_end_fail,
    item_status,
    item_beat,
    item_count,
    item_slot,
    item_entry,
    ret_valid,
    ret_status,
    ret_qid,
    ret_entry,
    drop_event
  } = out_q;

endmodule
