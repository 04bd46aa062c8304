# SISO lane: unit test, lint, spread proof and timing run
# Run from the repository root.

include dv/coverage/coverage.mk
include dv/verilator.mk

LANE_BUILD := build/lane
LANE_RTL := rtl/common/alf_pkg.sv $(shell cat rtl/lane/lane.f)
LANE_MODEL := $(wildcard dv/model/*.c)
LANE_TB := dv/model/alf_model_dpi_pkg.sv dv/unit/lane/alf_lane_tb.sv
LANE_VLT := dv/unit/lane/lane_waivers.vlt
LANE_SEED ?= 1
LANE_JOBS ?= 3
FLOW_HOME ?= /opt/orfs/flow

.PHONY: lane-test lane-step-test lane-lint lane-formal lane-xstart synth-lane place-lane

lane-lint:
	@echo "lane-lint: verilator"
	verilator --lint-only -Wall --timing $(LANE_VLT) $(LANE_RTL) --top-module alf_siso_lane
	@echo "lane-lint: slang"
	slang --quiet $(LANE_RTL) --top alf_siso_lane

$(LANE_BUILD)/model/libalfmodel.a: $(LANE_MODEL) dv/model/alf_model.h
	@mkdir -p $(LANE_BUILD)/model
	cd $(LANE_BUILD)/model && gcc -O2 -std=c11 -fPIC -I$(CURDIR)/dv/model -c $(addprefix $(CURDIR)/,$(LANE_MODEL))
	ar rcs $@ $(LANE_BUILD)/model/*.o

$(LANE_BUILD)/sim/Valf_lane_tb: $(LANE_RTL) $(LANE_TB) $(LANE_VLT) $(LANE_BUILD)/model/libalfmodel.a
	@mkdir -p $(LANE_BUILD)/sim
	verilator --binary $(COV_VFLAGS) --timing --assert -Wall --x-assign unique --x-initial unique \
	  -j $(LANE_JOBS) $(TB_SPLIT) $(TB_OPT) --Mdir $(LANE_BUILD)/sim --top-module alf_lane_tb -o Valf_lane_tb \
	  $(LANE_VLT) $(LANE_RTL) $(LANE_TB) $(CURDIR)/$(LANE_BUILD)/model/libalfmodel.a -LDFLAGS -lm

lane-test: $(LANE_BUILD)/sim/Valf_lane_tb
	@mkdir -p $(COV_DIR)/lane-test
	$(LANE_BUILD)/sim/Valf_lane_tb +verilator+seed+$(LANE_SEED) +verilator+rand+reset+2 $(SIM_ARGS) +seed=$(LANE_SEED) \
	  $(call cov_file,lane-test,seed$(LANE_SEED)) | tee $(LANE_BUILD)/sim/test.log
	@# The testbench counts failed checks and still exits 0, so pass only on its summary line
	@grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(LANE_BUILD)/sim/test.log | tail -n 1 | grep -q ' 0 failed$$'

# Radix-8 steps: mixed step kinds, the triple partition, masked candidates and reset. It keeps its
# own model library, so that make -j never builds one library from two targets at once.
LANE_STEP_BUILD := build/lane_step
LANE_STEP_TB := dv/model/alf_model_dpi_pkg.sv dv/unit/lane/alf_lane_step_tb.sv

# Compile the step testbench without optimization. Its run grows from 2 to 17 seconds, but most of
# its mutant rows compile the whole model again, and do so in 60% of the time.
LANE_STEP_OPT := $(TB_OPT_NONE)

$(LANE_STEP_BUILD)/model/libalfmodel.a: $(LANE_MODEL) dv/model/alf_model.h
	@mkdir -p $(@D)
	cd $(@D) && gcc -O2 -std=c11 -fPIC -I$(CURDIR)/dv/model -c $(addprefix $(CURDIR)/,$(LANE_MODEL))
	ar rcs $@ $(@D)/*.o

$(LANE_STEP_BUILD)/sim/Valf_lane_step_tb: $(LANE_RTL) $(LANE_STEP_TB) $(LANE_VLT) $(LANE_STEP_BUILD)/model/libalfmodel.a
	@mkdir -p $(@D)
	verilator --binary $(COV_VFLAGS) --timing --assert -Wall --x-assign unique --x-initial unique \
	  -j $(LANE_JOBS) $(TB_SPLIT) $(LANE_STEP_OPT) --Mdir $(@D) --top-module alf_lane_step_tb -o Valf_lane_step_tb \
	  $(LANE_VLT) $(LANE_RTL) $(LANE_STEP_TB) $(CURDIR)/$(LANE_STEP_BUILD)/model/libalfmodel.a -LDFLAGS -lm

lane-step-test: $(LANE_STEP_BUILD)/sim/Valf_lane_step_tb
	@mkdir -p $(COV_DIR)/lane-step-test
	$< +verilator+seed+$(LANE_SEED) +verilator+rand+reset+2 $(SIM_ARGS) +seed=$(LANE_SEED) \
	  $(call cov_file,lane-step-test,seed$(LANE_SEED)) | tee $(LANE_STEP_BUILD)/sim/test.log
	@grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(LANE_STEP_BUILD)/sim/test.log | tail -n 1 | grep -q ' 0 failed$$'

# Start from unknown state in four-state simulation. Icarus cannot read the packages, so Yosys
# writes the elaborated lane as plain Verilog first, with every register a reg without initial value.
LANE_XSTART_TB := dv/unit/lane/alf_lane_xstart_tb.sv

$(LANE_BUILD)/xstart/alf_siso_lane_rtl.v: $(LANE_RTL)
	@mkdir -p $(LANE_BUILD)/xstart
	yosys -q -p "read_slang -D SYNTHESIS $(LANE_RTL) --top alf_siso_lane; hierarchy -top alf_siso_lane; \
	  proc; opt_clean; write_verilog -noattr $@"

$(LANE_BUILD)/xstart/rtl.vvp: $(LANE_BUILD)/xstart/alf_siso_lane_rtl.v $(LANE_XSTART_TB)
	iverilog -g2012 -o $@ -s alf_lane_xstart_tb $(LANE_XSTART_TB) $<

lane-xstart: $(LANE_BUILD)/xstart/rtl.vvp
	vvp -n $< +seed=$(LANE_SEED) | tee $(LANE_BUILD)/xstart/test.log
	@grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(LANE_BUILD)/xstart/test.log || \
	  { echo "lane-xstart: FAILED"; exit 1; }
	@echo "lane-xstart: passed"

# Unbounded spread proof of both add-compare-select units in both modes, 32 tasks, two at a time
lane-formal:
	dv/formal/run.sh acs_spread

synth-lane:
	@mkdir -p $(LANE_BUILD)/flow
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/lane/config.mk floorplan
	@grep -h -A2 "report_worst_slack\|report_tns" $(LANE_BUILD)/flow/reports/asap7/alf_siso_lane/base/2_floorplan_final.rpt

place-lane: synth-lane
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/lane/config.mk \
	  do-3_1_place_gp_skip_io do-3_2_place_iop do-3_3_place_gp
