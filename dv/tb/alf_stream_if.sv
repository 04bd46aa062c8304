// Input request and stream bundle

interface alf_stream_if (
    input logic clk,
    input logic rst_n
);
  import alf_pkg::*;
  import alf_tb_pkg::STREAM_CHECK_W;
  import alf_tb_pkg::STREAM_USER_W;

  // LLR requests and stream
  logic                             llr_req_valid;
  logic                             llr_req_ready;
  logic [             REQ_ID_W-1:0] llr_req_id;
  logic [       STREAM_CHECK_W-1:0] llr_req_check;
  logic [              QUEUE_W-1:0] llr_req_queue;
  logic [                TAG_W-1:0] llr_req_tag;
  logic [LLR_PER_BEAT*LLR_IN_W-1:0] llr_tdata;
  logic [         LLR_PER_BEAT-1:0] llr_tkeep;
  logic                             llr_tlast;
  logic [        STREAM_USER_W-1:0] llr_tuser;
  logic                             llr_tvalid;
  logic                             llr_tready;

  // Encoder requests, bit stream and coded stream
  logic                             bit_req_valid;
  logic                             bit_req_ready;
  logic [             REQ_ID_W-1:0] bit_req_id;
  logic [       STREAM_CHECK_W-1:0] bit_req_check;
  logic [              QUEUE_W-1:0] bit_req_queue;
  logic [                TAG_W-1:0] bit_req_tag;
  logic [                     63:0] bit_tdata;
  logic                             bit_tlast;
  logic [        STREAM_USER_W-1:0] bit_tuser;
  logic                             bit_tvalid;
  logic                             bit_tready;
  logic [                    127:0] cod_tdata;
  logic                             cod_tlast;
  logic [                     39:0] cod_tuser;
  logic                             cod_tvalid;
  logic                             cod_tready;
  logic                             irq;

endinterface
