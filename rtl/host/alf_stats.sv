// Error and statistics counters

module alf_stats
  import alf_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 cpl_event_valid,
    input  alf_cpl_event_t                       cpl_event,
    input  logic                                 drop_event,
    input  logic                                 drop_clear,
    input  logic           [NUM_QUEUES-1:0][3:0] q_counter_clear,
    output logic           [               31:0] drop_count,
    output logic           [NUM_QUEUES-1:0][3:0][31:0] q_counters
);

endmodule
