// Error and statistics counters

module alf_stats
  import alf_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       cpl_event_valid,
    input  alf_cpl_event_t                             cpl_event,
    input  logic                                       drop_event,
    input  logic                                       drop_clear,
    input  logic           [NUM_QUEUES-1:0][3:0]       q_counter_clear,
    output logic           [          31:0]            drop_count,
    output logic           [NUM_QUEUES-1:0][3:0][31:0] q_counters
);

  localparam int BLOCKS = 0;
  localparam int CRC_FAILS = 1;
  localparam int CLIPPED = 2;
  localparam int ERRORS = 3;
  localparam int ERR_COUNT_W = 24;

  logic decoded;
  logic crc_failed;
  logic errored;

  assign decoded = (cpl_event.status == 8'(ST_OK)) || (cpl_event.status == 8'(ST_CRC_FAIL)) ||
      (cpl_event.status == 8'(ST_NO_CRC));
  assign crc_failed = (cpl_event.status == 8'(ST_CRC_FAIL));
  assign errored = (cpl_event.status >= 8'(ST_DESC_INVALID));

  // Per-queue counters, a clear in the same cycle as an update yields the update alone
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic        hit;
    logic [31:0] blocks_base;
    logic [31:0] crc_base;
    logic [31:0] clip_base;
    logic [31:0] errors_base;

    assign hit = cpl_event_valid && (cpl_event.qid == QUEUE_W'(q));
    assign blocks_base = q_counter_clear[q][BLOCKS] ? '0 : q_counters[q][BLOCKS];
    assign crc_base = q_counter_clear[q][CRC_FAILS] ? '0 : q_counters[q][CRC_FAILS];
    assign clip_base = q_counter_clear[q][CLIPPED] ? '0 : q_counters[q][CLIPPED];
    assign errors_base = q_counter_clear[q][ERRORS] ? '0 : q_counters[q][ERRORS];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        q_counters[q] <= '0;
      end else begin
        q_counters[q][BLOCKS] <= blocks_base + 32'(hit && decoded);
        q_counters[q][CRC_FAILS] <= crc_base + 32'(hit && crc_failed);
        q_counters[q][CLIPPED] <= clip_base + (hit ? 32'(cpl_event.clip_count) : 32'd0);
        if (hit && errored) begin
          q_counters[q][ERRORS] <= {errors_base[31:8] + ERR_COUNT_W'(1), cpl_event.status};
        end else begin
          q_counters[q][ERRORS] <= errors_base;
        end
      end
    end
  end

  // Packets drained without a job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drop_count <= '0;
    else drop_count <= (drop_clear ? 32'd0 : drop_count) + 32'(drop_event);
  end

`ifndef SYNTHESIS
  a_event_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cpl_event_valid));
  a_event_fields :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_event_valid |-> !$isunknown(
      cpl_event
  ) && cpl_event.status <= 8'(ST_BUS_ERROR));
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_check
    for (genvar i = 0; i < 4; i++) begin : g_counter
      a_clear_alone :
      assert property (@(posedge clk) disable iff (!rst_n)
                       q_counter_clear[q][i] && !g_queue[q].hit |=> q_counters[q][i] == '0);
    end
  end
  a_drop_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop_clear && !drop_event |=> drop_count == '0);
`endif

endmodule
