# Channel loader unit test


include dv/coverage/coverage.mk
include dv/verilator.mk
SHELL := /bin/bash
LOADER_BUILD ?= build/front/loader
LOADER_SEEDS ?= 1 2

LOADER_RTL := rtl/common/alf_pkg.sv rtl/common/alf_ram_sp.sv rtl/front/alf_loader_map.sv \
              rtl/front/alf_loader_sel_copy.sv rtl/front/alf_chan_loader.sv
LOADER_VFLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
                 -O2 -j 2 $(TB_SPLIT) $(TB_OPT) dv/unit/rate_rec/lint.vlt

.PHONY: loader-test

$(LOADER_BUILD)/Vtb_loader: $(LOADER_RTL) dv/unit/loader/tb_loader.sv dv/unit/loader/loader.mk
	@mkdir -p $(LOADER_BUILD)
	@echo "loader: building the testbench"
	verilator $(LOADER_VFLAGS) $(COV_VFLAGS) --Mdir $(LOADER_BUILD) --top-module tb_loader \
	  $(LOADER_RTL) dv/unit/loader/tb_loader.sv -o Vtb_loader \
	  > $(LOADER_BUILD)/build.log 2>&1 || { tail -40 $(LOADER_BUILD)/build.log; exit 1; }

loader-test: $(LOADER_BUILD)/Vtb_loader
	@set -e; total_pass=0; total_fail=0; \
	mkdir -p $(COV_DIR)/loader-test; \
	for seed in $(LOADER_SEEDS); do \
	  echo "loader: running seed $$seed"; \
	  $(LOADER_BUILD)/Vtb_loader +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(SIM_ARGS) \
	    $(call cov_file,loader-test,seed$$seed) \
	    | tee $(LOADER_BUILD)/seed$$seed.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(LOADER_BUILD)/seed$$seed.log | tail -1); \
	  if [ -z "$$line" ]; then echo "seed $$seed did not finish"; total_fail=$$((total_fail + 1)); continue; fi; \
	  total_pass=$$((total_pass + $$(echo $$line | cut -d' ' -f1))); \
	  total_fail=$$((total_fail + $$(echo $$line | cut -d' ' -f3))); \
	done; \
	echo "$$total_pass passed, $$total_fail failed"; \
	test $$total_fail -eq 0

# Macro variant: the RAM wrappers map onto the macro models
ifdef ALF_RAM_MACROS
LOADER_VFLAGS += -f dv/ram/ram.f
endif

.PHONY: loader-test-macro
loader-test-macro:
	$(MAKE) --no-print-directory -f dv/unit/loader/loader.mk loader-test ALF_RAM_MACROS=1 COV_VFLAGS= \
	  LOADER_BUILD=build/front/loader-macro
