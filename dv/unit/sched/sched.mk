# Scheduler unit test, run from the repository root

include dv/coverage/coverage.mk
include dv/verilator.mk

SCHED_BUILD ?= build/sched
SCHED_SEED ?= 1
SCHED_FILES := -f rtl/common/common.f -f rtl/sched/sched.f
# Properties of the unit proofs, bound into the completion unit and the scheduler
SCHED_PROPS := dv/formal/sched_cpl/alf_sched_cpl_props.sv dv/formal/sched_cpl/alf_sched_cpl_bind.sv \
	dv/formal/sched_progress/alf_sched_progress_props.sv dv/formal/sched_progress/alf_sched_progress_bind.sv
SCHED_FILES += $(SCHED_PROPS)
# Reference model of the K, CODE and permutation checks and of the job windows
SCHED_C := $(abspath dv/model/alf_model.c dv/model/alf_model_duo.c dv/unit/sched/tb_sched_dpi.c)
SCHED_CDEPS := $(SCHED_C) dv/model/alf_model.h
SCHED_VFLAGS := --timing --assert -Wall --x-assign unique --x-initial unique \
	dv/unit/sched/sched_lint.vlt
# The testbench is not held to the lint rules; sched-lint covers the RTL
SCHED_TBFLAGS := --timing --assert --x-assign unique --x-initial unique -Wno-lint -Wno-style -Wno-MULTIDRIVEN

# Macro variant: the RAM wrappers map onto the macro models
ifdef ALF_RAM_MACROS
SCHED_FILES += -f dv/ram/ram.f
endif

.PHONY: sched-test sched-lint sched-test-macro

sched-lint:
	@echo "sched-lint: verilator"
	verilator --lint-only $(SCHED_VFLAGS) $(SCHED_FILES) --top-module alf_sched
	@echo "sched-lint: slang"
	slang -q $(SCHED_FILES) --top alf_sched

$(SCHED_BUILD)/ship/Vtb_sched: $(shell cat rtl/common/common.f rtl/sched/sched.f) dv/unit/sched/tb_sched.sv $(SCHED_CDEPS)
	@mkdir -p $(SCHED_BUILD)/ship
	verilator --binary $(COV_VFLAGS) $(SCHED_TBFLAGS) -j 2 $(TB_SPLIT) $(TB_OPT) --Mdir $(SCHED_BUILD)/ship \
		-CFLAGS -I$(abspath dv/model) $(SCHED_FILES) dv/unit/sched/tb_sched.sv $(SCHED_C) \
		--top-module tb_sched -o Vtb_sched -GCFG_SEL=0

$(SCHED_BUILD)/small/Vtb_sched: $(shell cat rtl/common/common.f rtl/sched/sched.f) dv/unit/sched/tb_sched.sv $(SCHED_CDEPS)
	@mkdir -p $(SCHED_BUILD)/small
	verilator --binary $(COV_VFLAGS) $(SCHED_TBFLAGS) -j 2 $(TB_SPLIT) $(TB_OPT) --Mdir $(SCHED_BUILD)/small \
		-CFLAGS -I$(abspath dv/model) $(SCHED_FILES) dv/unit/sched/tb_sched.sv $(SCHED_C) \
		--top-module tb_sched -o Vtb_sched -GCFG_SEL=1

sched-test: $(SCHED_BUILD)/ship/Vtb_sched $(SCHED_BUILD)/small/Vtb_sched
	@mkdir -p $(COV_DIR)/sched-test
	@for config in ship small; do \
		echo "sched-test: $$config configuration"; \
		( $(SCHED_BUILD)/$$config/Vtb_sched +seed=$(SCHED_SEED) +verilator+rand+reset+2 $(SIM_ARGS) \
		  $(call cov_file,sched-test,$$config); \
		  echo $$? > $(SCHED_BUILD)/$$config.status ) | tee $(SCHED_BUILD)/$$config.log; \
		test "$$(cat $(SCHED_BUILD)/$$config.status)" = 0 || exit 1; \
		grep -q "^[0-9]* passed, 0 failed$$" $(SCHED_BUILD)/$$config.log || exit 1; \
	done

$(SCHED_BUILD)/ship/Vtb_sched $(SCHED_BUILD)/small/Vtb_sched: $(SCHED_PROPS)

sched-test-macro:
	$(MAKE) --no-print-directory -f dv/unit/sched/sched.mk sched-test ALF_RAM_MACROS=1 COV_VFLAGS= \
		SCHED_BUILD=build/sched-macro
