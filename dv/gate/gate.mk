# Reduced top: flat netlist, gate-level top test and start from unknown state
# Run from the repository root. Neither check is part of make ci.

include dv/tb/tb.mk

FLOW_HOME ?= /opt/orfs/flow
GATE_BUILD := build/gate
GATE_NETLIST := $(GATE_BUILD)/alf_top_small_gate.v
GATE_JOBS ?= 2
GATE_SEED ?= 1
GATE_TIMEOUT ?= 7200
PLATFORM_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow-corner RVT cell libraries, unpacked under the names that syn/gate/gate.ys reads
GATE_LIB_GROUPS := ao:AO_RVT_SS_nldm_211120.lib.gz invbuf:INVBUF_RVT_SS_nldm_220122.lib.gz \
	oa:OA_RVT_SS_nldm_211120.lib.gz seq:SEQ_RVT_SS_nldm_220123.lib simple:SIMPLE_RVT_SS_nldm_211120.lib.gz
GATE_MACROS := fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39 \
	fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
GATE_CELL_LIBS := $(foreach group,$(GATE_LIB_GROUPS),$(GATE_BUILD)/lib/$(firstword $(subst :, ,$(group))).lib)
GATE_MACRO_LIBS := $(foreach macro,$(GATE_MACROS),$(GATE_BUILD)/lib/$(macro).lib)

# Cell models of the platform for four-state simulation, with the physical-only cells empty
GATE_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_RAM_MODELS := $(filter-out +define%,$(shell cat dv/ram/ram.f))

.PHONY: top-gate top-gate-xstart top-gate-synth gate-libs
.DELETE_ON_ERROR:

gate-libs:
	@[ -d $(PLATFORM_LIB) ] || { echo "gate: $(PLATFORM_LIB) is missing, set FLOW_HOME"; exit 1; }
	@mkdir -p $(GATE_BUILD)/lib
	@for group in $(GATE_LIB_GROUPS); do \
	  name=$${group%%:*}; file=$(PLATFORM_LIB)/asap7sc7p5t_$${group#*:}; \
	  [ -f $(GATE_BUILD)/lib/$$name.lib ] && [ $(GATE_BUILD)/lib/$$name.lib -nt $$file ] && continue; \
	  case $$file in *.gz) zcat $$file ;; *) cat $$file ;; esac > $(GATE_BUILD)/lib/$$name.lib || exit 1; \
	done
	@for macro in $(GATE_MACROS); do cp -u $(PLATFORM_LIB)/$$macro.lib $(GATE_BUILD)/lib/ || exit 1; done

# Synthesize the reduced top flat onto the cells, with the RAM macros as boxes
$(GATE_NETLIST): syn/gate/gate.ys dv/lint/alf_top_small.sv $(shell find rtl -name '*.sv' -o -name '*.f') | gate-libs
	@echo "gate: synthesizing the reduced top, started $$(date +%T)"
	@start=$$(date +%s); \
	TMPDIR=/tmp nice -n 5 yosys -q -l $(GATE_BUILD)/yosys.log -s syn/gate/gate.ys > $(GATE_BUILD)/yosys.out 2>&1 || \
	  { tail -20 $(GATE_BUILD)/yosys.out; echo "gate: synthesis FAILED"; exit 1; }; \
	echo "gate: synthesis finished in $$(( $$(date +%s) - start )) s"
	@awk '/ cells$$/ {n = $$1} /Chip area/ {a = $$NF} END {print "gate: " n " cells, area " a " um2"}' $(GATE_BUILD)/stat.txt

top-gate-synth: $(GATE_NETLIST)

# Flatten the netlist onto the cell functions of the Liberty files for Verilator, with the macros
# as boxes. Verilator inlining 900,000 cell instances ran for over 10 minutes at 8.5 GB without
# finishing, and the flat copy builds in a fraction of the time and memory. Remove the unused
# second flip-flop of each cell and purge the internal names, because every net costs memory.
GATE_FLAT := $(GATE_BUILD)/alf_top_small_flat.v
READ_CELLS := $(foreach lib,$(GATE_CELL_LIBS),read_liberty -ignore_miss_func $(lib);)
READ_MACROS := $(foreach lib,$(GATE_MACRO_LIBS),read_liberty -lib $(lib);)

$(GATE_FLAT): $(GATE_NETLIST) dv/gate/gate.mk | gate-libs
	@echo "gate: flattening the netlist onto the cell functions, started $$(date +%T)"
	@start=$$(date +%s); \
	TMPDIR=/tmp nice -n 5 yosys -q -l $(GATE_BUILD)/flatten.log -p "$(READ_CELLS) opt_clean -purge; $(READ_MACROS) \
	  read_verilog $(GATE_NETLIST); hierarchy -check -top alf_top_small; flatten -noscopeinfo; \
	  opt_clean -purge; write_verilog -noattr $@" > $(GATE_BUILD)/flatten.out 2>&1 || \
	  { tail -20 $(GATE_BUILD)/flatten.out; echo "gate: flattening FAILED"; exit 1; }; \
	echo "gate: flattening finished in $$(( $$(date +%s) - start )) s"

# Compile the generated code unoptimized to keep the build short, since the test runs only a few
# thousand cycles. Skip the data-flow optimization, which takes most of the Verilator time on a
# flat netlist. Verilate and compile in two steps, so that Verilator's 10 GB are released
# before the compilers start, and join the generated files into one group per job, because each
# file would otherwise load the 360 MB precompiled header again.
GATE_OPT ?= -O0

GATE_SIM_SOURCES := rtl/common/alf_pkg.sv dv/gate/alf_top_gate.sv $(GATE_FLAT) $(GATE_RAM_MODELS)

$(GATE_BUILD)/sim/Valf_tb_top: $(GATE_FLAT) dv/gate/alf_top_gate.sv $(wildcard dv/tb/*.svh) \
		$(TB_SOURCES) $(TB_C_SOURCES) $(GATE_RAM_MODELS)
	@mkdir -p $(GATE_BUILD)/sim
	@echo "gate: building the top-level testbench on the netlist, started $$(date +%T)"
	@start=$$(date +%s); \
	nice -n 5 verilator --main --exe --timing --assert -fno-dfg -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
	  dv/tb/tb_waivers.vlt --x-assign unique --x-initial unique --top-module alf_tb_top -Idv/tb -Irtl/common \
	  -CFLAGS "$(GATE_OPT) -I$(CURDIR)/dv/model -I$(CURDIR)/sw" --output-groups $(GATE_JOBS) --Mdir $(GATE_BUILD)/sim \
	  $(GATE_SIM_SOURCES) $(TB_SOURCES) $(TB_C_SOURCES) > $(GATE_BUILD)/build.log 2>&1 || \
	  { tail -30 $(GATE_BUILD)/build.log; echo "gate: verilation FAILED"; exit 1; }; \
	echo "gate: verilation finished in $$(( $$(date +%s) - start )) s"; \
	nice -n 5 $(MAKE) -C $(GATE_BUILD)/sim -f Valf_tb_top.mk -j $(GATE_JOBS) >> $(GATE_BUILD)/build.log 2>&1 || \
	  { tail -30 $(GATE_BUILD)/build.log; echo "gate: build FAILED"; exit 1; }; \
	echo "gate: build finished in $$(( $$(date +%s) - start )) s"

# Run the gate test from a random initial state; the testbench counts failures without stopping
top-gate: $(GATE_BUILD)/sim/Valf_tb_top
	@echo "gate: running the gate test, seed $(GATE_SEED)"
	@start=$$(date +%s); \
	TB_TIMEOUT=$(GATE_TIMEOUT) dv/tb/run_tests.sh $< $(GATE_BUILD)/logs $(GATE_SEED) gate || \
	  { echo "top-gate: FAILED, log in $(GATE_BUILD)/logs/gate.log"; exit 1; }; \
	echo "top-gate: passed in $$(( $$(date +%s) - start )) s"

# Start the netlist from unknown state in Icarus, on the platform's cell models. The macro
# models return unknown data wherever the macro's own is undefined.
$(GATE_BUILD)/xstart/gate.vvp: $(GATE_NETLIST) dv/gate/alf_top_xstart_tb.sv $(GATE_RAM_MODELS)
	@mkdir -p $(GATE_BUILD)/xstart
	@for file in $(GATE_CELL_MODELS); do \
	  [ -f $$file ] || { echo "top-gate-xstart: $$file is missing"; exit 1; }; done
	@[ $(words $(GATE_CELL_MODELS)) -gt 1 ] || { echo "top-gate-xstart: no cell models under $(FLOW_HOME)"; exit 1; }
	@echo "gate: compiling the netlist with the cell models in Icarus"
	nice -n 5 iverilog -g2012 -DSYNTHESIS -DALF_RAM_UNKNOWN -o $@ -s alf_top_xstart_tb dv/gate/alf_top_xstart_tb.sv \
	  $(GATE_NETLIST) $(GATE_RAM_MODELS) $(GATE_CELL_MODELS) > $(GATE_BUILD)/xstart/build.log 2>&1 || \
	  { tail -30 $(GATE_BUILD)/xstart/build.log; echo "top-gate-xstart: build FAILED"; exit 1; }

top-gate-xstart: $(GATE_BUILD)/xstart/gate.vvp
	vvp -n $< | tee $(GATE_BUILD)/xstart/sim.log
	@grep -Eq "^[1-9][0-9]* passed, 0 failed$$" $(GATE_BUILD)/xstart/sim.log || \
	  { echo "top-gate-xstart: FAILED"; exit 1; }
	@echo "top-gate-xstart: passed"
