// Encoder request table and buffer ownership properties

module alf_enc_table_props
  import alf_enc_pkg::*;
#(
    localparam int USED_W = $clog2(NUM_BUFS + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                match_push,
    input logic [  USED_W-1:0] entries_used,
    input logic [NUM_BUFS-1:0] buf_busy,
    input logic [NUM_BUFS-1:0] buf_retired,
    input logic                fail_valid,
    input logic [   BUF_W-1:0] fail_buf,
    input logic                release_valid,
    input logic [   BUF_W-1:0] release_buf
);

  // A job is offered to the request table only while one of its entries is free
  a_table_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !match_push || entries_used < USED_W'(NUM_BUFS));

  // A failure or a release names a buffer that is held and not yet given back
  a_fail_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !fail_valid || (32'(fail_buf) < NUM_BUFS && buf_busy[fail_buf] &&
                   !buf_retired[fail_buf]));
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !release_valid || (32'(release_buf) < NUM_BUFS && buf_busy[release_buf] &&
                   !buf_retired[release_buf]));

endmodule
