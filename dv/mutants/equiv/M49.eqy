# Mutant M49 against the bank network, inside the legal input ranges
[gold]
read_slang -D SYNTHESIS @ROOT@/rtl/common/alf_pkg.sv @ROOT@/rtl/ilv/alf_bank_net.sv @ROOT@/dv/mutants/equiv/alf_bank_net_legal.sv --top alf_bank_net_legal @PARAMS@
prep -top alf_bank_net_legal
async2sync

[gate]
read_slang -D SYNTHESIS @ROOT@/rtl/common/alf_pkg.sv @GATE@/rtl/ilv/alf_bank_net.sv @ROOT@/dv/mutants/equiv/alf_bank_net_legal.sv --top alf_bank_net_legal @PARAMS@
prep -top alf_bank_net_legal
async2sync

# Match the ports only, as the mutant differs in lanes that are never selected
[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match windows
gold-match in_valid
gold-match sel_cls
gold-match sel_rot
gold-match in_data
gold-match out_valid
gold-match out_data
gold-match out_we

[strategy sat]
use sat
depth 1
