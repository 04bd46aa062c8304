[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top alf_sched_progress_formal alf_pkg.sv alf_sched_pkg.sv alf_ram_1r1w.sv alf_fifo.sv alf_sched_cpl.sv alf_sched_report.sv alf_sched_progress_props.sv alf_sched_progress_formal.sv
hierarchy -top alf_sched_progress_formal
cutpoint w:u_cpl.entry_word w:u_cpl.result_word w:u_cpl.wr_dat w:u_cpl.wr_req w:u_cpl.cq_addr
prep -top alf_sched_progress_formal

[files]
../../../rtl/common/alf_pkg.sv
../../../rtl/sched/alf_sched_pkg.sv
../../../rtl/common/alf_ram_1r1w.sv
../../../rtl/common/alf_fifo.sv
../../../rtl/sched/alf_sched_cpl.sv
../../../rtl/sched/alf_sched_report.sv
alf_sched_progress_props.sv
alf_sched_progress_formal.sv
