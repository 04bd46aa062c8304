// Error and statistics counters

module alf_stats
  import alf_pkg::*;
(
    input  logic                         clk,
    // Assertions use rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                         rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                         cpl_event_valid,
    input  alf_cpl_event_t               cpl_event,
    input  logic                         llr_drop_event,
    input  logic                         bit_drop_event,
    input  logic                         write_en,
    input  logic         [AXIL_ADDR_W-1:2] write_word,
    input  logic                         read_en,
    input  logic         [AXIL_ADDR_W-1:2] read_word,
    output logic                         write_hit,
    output logic                         read_hit,
    output logic         [AXIL_DATA_W-1:0] read_data
);

  // Counters of a queue, in register order
  localparam int BLOCKS = 0;
  localparam int CRC_FAILS = 1;
  localparam int CLIPPED = 2;
  localparam int ENC_BLOCKS = 3;
  localparam int DEC_ERRORS = 4;
  localparam int ENC_ERRORS = 5;
  localparam int NUM_COUNTERS = 6;
  localparam int COUNTER_SEL_W = 3;

  // Statistics at 0x200 + 0x40*q, the drop counter among the global registers
  localparam logic [AXIL_ADDR_W-1:8] STATS_PAGE = 8'h02;
  localparam logic [5:2] W_LAST_ERROR = 4'hC;
  localparam logic [AXIL_ADDR_W-1:2] W_DROP_LO = 14'h009;
  localparam logic [AXIL_ADDR_W-1:2] W_DROP_HI = 14'h00A;

  localparam int STATUS_W = 8;
  localparam int DROP_ADD_W = 2;

  logic                                                  write_page;
  logic                                                  read_page;
  logic [NUM_QUEUES-1:0]                                 hit;
  logic                                                  decoded;
  logic                                                  errored;
  logic [NUM_QUEUES-1:0][NUM_COUNTERS-1:0]               clear;
  logic [NUM_QUEUES-1:0][NUM_COUNTERS-1:0]               snap;
  logic [NUM_QUEUES-1:0][NUM_COUNTERS-1:0][COUNT_W-1:0]  add;
  logic [NUM_QUEUES-1:0][NUM_COUNTERS-1:0][31:0]         low;
  logic [NUM_QUEUES-1:0][NUM_COUNTERS-1:0][31:0]         shadow;
  logic [NUM_QUEUES-1:0][1:0][STATUS_W-1:0]              last_error;
  logic [NUM_QUEUES-1:0]                                 last_clear;
  logic                                                  drop_clear;
  logic                                                  drop_snap;
  logic [DROP_ADD_W-1:0]                                 drop_add;
  logic [31:0]                                           drop_low;
  logic [31:0]                                           drop_shadow;

  assign write_page = (write_word[AXIL_ADDR_W-1:8] == STATS_PAGE);
  assign read_page = (read_word[AXIL_ADDR_W-1:8] == STATS_PAGE);
  assign write_hit = write_page || (write_word == W_DROP_LO) || (write_word == W_DROP_HI);

  // Classify the completion
  assign decoded = (cpl_event.status == 8'(ST_OK)) || (cpl_event.status == 8'(ST_CRC_FAIL)) ||
      (cpl_event.status == 8'(ST_NO_CRC));
  assign errored = (cpl_event.status >= 8'(ST_DESC_INVALID));

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      hit[q] = cpl_event_valid && (cpl_event.qid == QUEUE_W'(q));
      add[q] = '0;
      add[q][BLOCKS] = COUNT_W'(hit[q] && !cpl_event.encode && decoded);
      add[q][CRC_FAILS] = COUNT_W'(hit[q] && !cpl_event.encode &&
                                   (cpl_event.status == 8'(ST_CRC_FAIL)));
      add[q][CLIPPED] = hit[q] ? cpl_event.clip_count : '0;
      add[q][ENC_BLOCKS] = COUNT_W'(hit[q] && cpl_event.encode &&
                                    (cpl_event.status == 8'(ST_OK)));
      add[q][DEC_ERRORS] = COUNT_W'(hit[q] && !cpl_event.encode && errored);
      add[q][ENC_ERRORS] = COUNT_W'(hit[q] && cpl_event.encode && errored);
    end
  end

  // Clears on any write, shadows on a low-word read
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      last_clear[q] = write_en && write_page && (write_word[7:6] == 2'(q)) &&
          (write_word[5:2] == W_LAST_ERROR);
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        clear[q][i] = write_en && write_page && (write_word[7:6] == 2'(q)) &&
            (write_word[5:3] == COUNTER_SEL_W'(i));
        snap[q][i] = read_en && read_page && (read_word[7:6] == 2'(q)) &&
            (read_word[5:3] == COUNTER_SEL_W'(i)) && !read_word[2];
      end
    end
    drop_clear = write_en && ((write_word == W_DROP_LO) || (write_word == W_DROP_HI));
    drop_snap = read_en && (read_word == W_DROP_LO);
    drop_add = DROP_ADD_W'(llr_drop_event) + DROP_ADD_W'(bit_drop_event);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    // Only the clip counter adds more than one
    for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
      localparam int ADD_W = (i == CLIPPED) ? COUNT_W : 1;

      alf_stats_counter #(
          .ADD_W(ADD_W)
      ) u_counter (
          .clk   (clk),
          .rst_n (rst_n),
          .clear (clear[q][i]),
          .add   (add[q][i][ADD_W-1:0]),
          .snap  (snap[q][i]),
          .low   (low[q][i]),
          .shadow(shadow[q][i])
      );
    end

    // Last error status, decode in byte 0 and encode in byte 1
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_error[q] <= '0;
      end else begin
        for (int kind = 0; kind < 2; kind++) begin
          if (hit[q] && errored && (cpl_event.encode == 1'(kind))) begin
            last_error[q][kind] <= cpl_event.status;
          end else if (last_clear[q]) begin
            last_error[q][kind] <= '0;
          end
        end
      end
    end
  end

  // Packets drained on either stream, both in one cycle count two
  alf_stats_counter #(
      .ADD_W(DROP_ADD_W)
  ) u_drop_counter (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (drop_clear),
      .add   (drop_add),
      .snap  (drop_snap),
      .low   (drop_low),
      .shadow(drop_shadow)
  );

  // Read view
  always_comb begin
    logic [QUEUE_W-1:0] queue;
    logic [COUNTER_SEL_W-1:0] counter;
    queue = read_word[7:6];
    counter = read_word[5:3];
    read_hit = 1'b1;
    read_data = '0;
    if (read_page) begin
      if (32'(counter) < NUM_COUNTERS) begin
        read_data = read_word[2] ? shadow[queue][counter] : low[queue][counter];
      end else if (read_word[5:2] == W_LAST_ERROR) begin
        read_data = AXIL_DATA_W'(last_error[queue]);
      end
    end else if (read_word == W_DROP_LO) begin
      read_data = drop_low;
    end else if (read_word == W_DROP_HI) begin
      read_data = drop_shadow;
    end else begin
      read_hit = 1'b0;
    end
  end

`ifndef SYNTHESIS
  a_event_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cpl_event_valid));
  a_event_fields :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_event_valid |-> !$isunknown(
      cpl_event
  ) && cpl_event.status <= 8'(ST_BUS_ERROR));
  a_drop_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({llr_drop_event, bit_drop_event}));
  a_encode_no_clips :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_event_valid && cpl_event.encode |-> cpl_event.clip_count == '0);
`endif

endmodule
