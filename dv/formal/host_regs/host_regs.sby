[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top alf_host_regs_formal alf_pkg.sv alf_stats_counter.sv alf_stats.sv alf_host_pset.sv alf_host_regs.sv alf_host_regs_props.sv alf_host_regs_formal.sv
prep -top alf_host_regs_formal

[files]
../../../rtl/common/alf_pkg.sv
../../../rtl/host/alf_stats_counter.sv
../../../rtl/host/alf_stats.sv
../../../rtl/host/alf_host_pset.sv
../../../rtl/host/alf_host_regs.sv
alf_host_regs_props.sv
alf_host_regs_formal.sv
