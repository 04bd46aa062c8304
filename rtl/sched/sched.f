rtl/sched/alf_sched_pkg.sv
rtl/sched/alf_sched_gcd.sv
rtl/sched/alf_sched_fetch.sv
rtl/sched/alf_sched_check.sv
rtl/sched/alf_sched_engines.sv
rtl/sched/alf_sched_hazard.sv
rtl/sched/alf_sched_dispatch.sv
rtl/sched/alf_sched_report.sv
rtl/sched/alf_sched_cpl.sv
rtl/sched/alf_sched.sv
