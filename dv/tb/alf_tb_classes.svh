// Top-level testbench classes

// These classes wait on clock edges, so they are declared inside the testbench module rather
// than in a package. A package with timing controls stops Verilator from verilating the lanes
// as separate hierarchical blocks.
import alf_regs_pkg::*;
import alf_model_dpi_pkg::*;
import alf_tb_pkg::*;

`include "alf_job.svh"
typedef class alf_tb_cov;
`include "alf_axil_drv.svh"
`include "alf_axi_mem.svh"
`include "alf_port_mon.svh"
`include "alf_llr_src.svh"
`include "alf_bit_src.svh"
`include "alf_cod_sink.svh"
`include "alf_scoreboard.svh"
`include "alf_sb_harq.svh"
`include "alf_host.svh"
`include "alf_host_ext.svh"
typedef class alf_campaign;
`include "alf_env.svh"
`include "alf_campaign.svh"
`include "alf_tb_cov.svh"
