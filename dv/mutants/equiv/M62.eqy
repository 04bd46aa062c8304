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
