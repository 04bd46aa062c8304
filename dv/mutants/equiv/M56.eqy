# Mutant M56 against the descriptor fetch stage
[gold]
read_slang -D SYNTHESIS @ROOT@/rtl/common/alf_pkg.sv @ROOT@/rtl/common/alf_fifo.sv @ROOT@/rtl/common/alf_ram_sp.sv @ROOT@/rtl/common/alf_ram_1r1w.sv @ROOT@/rtl/sched/alf_sched_pkg.sv @ROOT@/rtl/sched/alf_sched_fetch.sv --top alf_sched_fetch @PARAMS@
prep -top alf_sched_fetch
memory_map
async2sync

[gate]
read_slang -D SYNTHESIS @ROOT@/rtl/common/alf_pkg.sv @ROOT@/rtl/common/alf_fifo.sv @ROOT@/rtl/common/alf_ram_sp.sv @ROOT@/rtl/common/alf_ram_1r1w.sv @ROOT@/rtl/sched/alf_sched_pkg.sv @GATE@/rtl/sched/alf_sched_fetch.sv --top alf_sched_fetch @PARAMS@
prep -top alf_sched_fetch
memory_map
async2sync

[strategy sat]
use sat
depth 1

# Keep each wide register array in one partition, so that its write decoder is solved once and not
# once per bit
[collect *]
join rsp_desc
join pop_desc
join desc_rdata
join u_desc_ram.wdata
join slot_harq
join slot_info
