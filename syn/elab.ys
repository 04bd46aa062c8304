# Structural checks of the whole design in the reduced configuration
# The frontend inlines the hierarchy, so the shipped configuration (128 lanes) is left to the two linters
read_slang --unroll-limit=100000 -D SYNTHESIS -f rtl/alf.f dv/lint/alf_top_small.sv --top alf_top_small
hierarchy -check -top alf_top_small
proc
flatten
opt_expr -mux_undef
opt_clean
check -assert -nolatches
tee -q -o build/elab/stat.txt stat
# The frontend drives an undriven net with x, which the Makefile finds in this dump
tee -q -o build/elab/netlist.il dump
