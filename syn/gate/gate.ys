# Flat gate-level netlist of the reduced top on ASAP7

# Read the RAM macros as boxes
read_liberty -lib build/gate/lib/fakeram7_64x256.lib
read_liberty -lib build/gate/lib/fakeram7_128x64.lib
read_liberty -lib build/gate/lib/fakeram7_256x32.lib
read_liberty -lib build/gate/lib/fakeram7_2048x39.lib
read_liberty -lib build/gate/lib/fakeregfile_32x46.lib
read_liberty -lib build/gate/lib/fakeregfile_64x64.lib
read_liberty -lib build/gate/lib/fakeregfile_128x64.lib

# Read the reduced top with the wrappers on the macros
read_slang --unroll-limit=100000 -D SYNTHESIS -D ALF_RAM_MACROS -f rtl/alf.f dv/lint/alf_top_small.sv --top alf_top_small
hierarchy -check -top alf_top_small

# Synthesize flat
synth -flatten -noabc -top alf_top_small
check -assert -nolatches

# Map flip-flops to the slow-corner RVT cells
dfflibmap -liberty build/gate/lib/seq.lib -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*

# Map the logic with &nf alone, because ABC's default script (fraig, scorr, dc2, dch) ran for
# over 50 minutes on this netlist without finishing
abc -script syn/gate/map.abc -liberty build/gate/lib/ao.lib -liberty build/gate/lib/invbuf.lib -liberty build/gate/lib/oa.lib -liberty build/gate/lib/seq.lib -liberty build/gate/lib/simple.lib -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*
opt_clean -purge

tee -q -o build/gate/stat.txt stat -liberty build/gate/lib/ao.lib -liberty build/gate/lib/invbuf.lib -liberty build/gate/lib/oa.lib -liberty build/gate/lib/seq.lib -liberty build/gate/lib/simple.lib
write_verilog -noattr -noexpr build/gate/alf_top_small_gate.v
