// Top-level testbench package

package alf_tb_pkg;

  longint unsigned now_cycle;

  // Input request check word and stream TUSER
  localparam int STREAM_CHECK_W = 16;
  localparam int STREAM_USER_W = 8 + STREAM_CHECK_W;

  typedef virtual alf_ctl_if ctl_vif_t;
  typedef virtual alf_axil_if axil_vif_t;
  typedef virtual alf_axi_if axi_vif_t;
  typedef virtual alf_stream_if stream_vif_t;

  `include "alf_tb_log.svh"

endpackage
