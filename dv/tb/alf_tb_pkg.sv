// Top-level testbench classes

package alf_tb_pkg;
  import alf_pkg::*;
  import alf_regs_pkg::*;
  import alf_model_dpi_pkg::*;

  longint unsigned now_cycle;

  typedef virtual alf_ctl_if ctl_vif_t;
  typedef virtual alf_axil_if axil_vif_t;
  typedef virtual alf_axi_if axi_vif_t;
  typedef virtual alf_stream_if stream_vif_t;

  `include "alf_tb_log.svh"
  `include "alf_job.svh"
  `include "alf_axil_drv.svh"
  `include "alf_axi_mem.svh"
  `include "alf_llr_src.svh"
  `include "alf_bit_src.svh"
  `include "alf_cod_sink.svh"
  `include "alf_scoreboard.svh"
  `include "alf_sb_harq.svh"
  `include "alf_host.svh"
  `include "alf_host_ext.svh"
  `include "alf_env.svh"

endpackage
