rtl/host/alf_host_pset.sv
rtl/host/alf_host_regs.sv
rtl/host/alf_stats_counter.sv
rtl/host/alf_stats.sv
