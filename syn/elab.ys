# Structural checks of the whole design
read_slang -D SYNTHESIS -f rtl/alf.f --top alf_top
hierarchy -check -top alf_top
proc
flatten
opt_expr -mux_undef
opt_clean
check -assert -nolatches
# The slang frontend leaves undriven bits unreported, so expose them as cells and fail on any
setundef -undriven -anyconst
select -assert-none t:$anyconst
tee -q -o build/elab/stat.txt stat
