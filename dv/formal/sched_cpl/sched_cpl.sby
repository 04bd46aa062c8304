[tasks]
order
slots

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS -D FORMAL --top alf_sched_cpl_formal -G CHECK_RING=0 alf_pkg.sv alf_sched_pkg.sv alf_ram_1r1w.sv alf_fifo.sv alf_sched_cpl.sv alf_sched_cpl_props.sv alf_sched_cpl_formal.sv
slots: read_slang -D SYNTHESIS -D FORMAL --top alf_sched_cpl_formal -G CHECK_RING=1 alf_pkg.sv alf_sched_pkg.sv alf_ram_1r1w.sv alf_fifo.sv alf_sched_cpl.sv alf_sched_cpl_props.sv alf_sched_cpl_formal.sv
hierarchy -top alf_sched_cpl_formal
cutpoint w:u_dut.entry_word w:u_dut.result_word w:u_dut.wr_dat w:u_dut.wr_req w:u_dut.cq_addr
# The ordering does not depend on the ring indices, so the order task leaves them free
order: cutpoint w:u_dut.occupancy w:u_dut.cq_prod w:u_dut.cq_write_idx
# The ordering invariants are proved by the order task, so the slot task may assume them
slots: chformal -assert2assume t:$check c:*a_ring c:*a_slot_free %u %d
prep -top alf_sched_cpl_formal

[files]
../../../rtl/common/alf_pkg.sv
../../../rtl/sched/alf_sched_pkg.sv
../../../rtl/common/alf_ram_1r1w.sv
../../../rtl/common/alf_fifo.sv
../../../rtl/sched/alf_sched_cpl.sv
alf_sched_cpl_props.sv
alf_sched_cpl_formal.sv
