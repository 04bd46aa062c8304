# Structural checks of the whole design
# The reduced configuration is flattened so that loops and undriven nets across units are found;
# the shipped configuration is checked module by module, because flattening 128 lanes takes too long
read_slang -D SYNTHESIS -f rtl/alf.f dv/lint/alf_top_small.sv --top alf_top_small
hierarchy -check -top alf_top_small
proc
flatten
opt_expr -mux_undef
opt_clean
check -assert -nolatches
# The slang frontend leaves undriven bits unreported, so expose them as cells and fail on any
setundef -undriven -anyconst
select -assert-none t:$anyconst
tee -q -o build/elab/stat_small.txt stat
design -reset
read_slang -D SYNTHESIS -f rtl/alf.f --top alf_top
hierarchy -check -top alf_top
proc
opt_expr -mux_undef
opt_clean
check -assert -nolatches
setundef -undriven -anyconst
select -assert-none t:$anyconst
tee -q -o build/elab/stat.txt stat
