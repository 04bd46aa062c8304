# Mutant M62 against the HARQ combine stage
[gold]
read_slang -D SYNTHESIS @ROOT@/rtl/common/alf_pkg.sv @ROOT@/rtl/harq/alf_harq_comb.sv --top alf_harq_comb @PARAMS@
prep -top alf_harq_comb
async2sync

[gate]
read_slang -D SYNTHESIS @ROOT@/rtl/common/alf_pkg.sv @GATE@/rtl/harq/alf_harq_comb.sv --top alf_harq_comb @PARAMS@
prep -top alf_harq_comb
async2sync

[strategy sat]
use sat
depth 1

# Keep each wide value array in one partition, so that the module is checked in a few dozen
# partitions and not in over three thousand
[collect *]
join group_out
join beat_values
join sums_now
join part_now
join out_grp
join sum_data
join part0
join part1
