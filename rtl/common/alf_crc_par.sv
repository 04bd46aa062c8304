// Programmable parallel CRC

module alf_crc_par
  import alf_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               cfg_load,
    input  logic [CRC_MAX-1:0] poly,
    input  logic [        4:0] len,
    output logic               cfg_ready,
    input  logic               start,
    input  logic               data_valid,
    input  logic [       63:0] data,
    input  logic               data_last,
    output logic               result_valid,
    output logic               result_pass
);

endmodule
