# HARQ combiner unit test

include dv/coverage/coverage.mk
include dv/verilator.mk

HARQ_BUILD ?= build/harq/harq
HARQ_SEEDS ?= 1 2
HARQ_SRCS = dv/unit/axi/waivers.vlt $(shell sed 's/^-f //' rtl/common/common.f) \
  $(shell cat rtl/axi/axi.f rtl/harq/harq.f) dv/unit/axi/axi_mem_model.sv dv/unit/harq/tb_harq.sv
# Write path properties of the unit proof, bound into the write stage
HARQ_SRCS += dv/formal/harq_wr/alf_harq_wr_props.sv dv/formal/harq_wr/alf_harq_wr_bind.sv
HARQ_C = $(abspath dv/model/alf_model_harq.c dv/unit/harq/tb_harq_dpi.c)

.PHONY: harq-test harq-build

harq-build: $(HARQ_BUILD)/Vtb_harq

$(HARQ_BUILD)/Vtb_harq: $(HARQ_SRCS) $(HARQ_C) dv/model/alf_model.h dv/unit/harq/harq.mk
	@echo "Building HARQ combiner testbench"
	@mkdir -p $(HARQ_BUILD)
	verilator --binary $(COV_VFLAGS) --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
	  --build-jobs 2 $(TB_SPLIT) $(TB_OPT) -CFLAGS -I$(abspath dv/model) --top-module tb_harq -Mdir $(HARQ_BUILD) \
	  -o Vtb_harq $(HARQ_SRCS) $(HARQ_C) \
	  > $(HARQ_BUILD).build.log 2>&1 || (cat $(HARQ_BUILD).build.log; exit 1)

harq-test: $(HARQ_BUILD)/Vtb_harq
	@total_pass=0; total_fail=0; \
	mkdir -p $(COV_DIR)/harq-test; \
	for seed in $(HARQ_SEEDS); do \
	  echo "Running HARQ combiner test, seed $$seed"; \
	  $(HARQ_BUILD)/Vtb_harq +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(SIM_ARGS) \
	    $(call cov_file,harq-test,seed$$seed) \
	    > $(HARQ_BUILD).seed$$seed.log 2>&1; \
	  grep -E 'FAIL|Error|phase|throughput|in flight' $(HARQ_BUILD).seed$$seed.log | head -40; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(HARQ_BUILD).seed$$seed.log | tail -1); \
	  if [ -z "$$line" ]; then echo "seed $$seed did not finish"; total_fail=$$((total_fail + 1)); continue; fi; \
	  echo "seed $$seed: $$line"; \
	  total_pass=$$((total_pass + $$(echo $$line | cut -d' ' -f1))); \
	  total_fail=$$((total_fail + $$(echo $$line | cut -d' ' -f3))); \
	done; \
	echo "$$total_pass passed, $$total_fail failed"; \
	test $$total_fail -eq 0

# Macro variant: the RAM wrappers map onto the macro models
ifdef ALF_RAM_MACROS
HARQ_SRCS += -f dv/ram/ram.f
endif

.PHONY: harq-test-macro
harq-test-macro:
	$(MAKE) --no-print-directory -f dv/unit/harq/harq.mk harq-test ALF_RAM_MACROS=1 COV_VFLAGS= \
	  HARQ_BUILD=build/harq/harq-macro
