rtl/sched/alf_sched.sv
