# Rate recovery unit test


include dv/coverage/coverage.mk
include dv/verilator.mk
SHELL := /bin/bash
RATE_REC_BUILD ?= build/front/rate_rec
RATE_REC_SEEDS ?= 1 2

RATE_REC_RTL := rtl/common/alf_pkg.sv rtl/common/alf_fifo.sv rtl/common/alf_stream_match.sv rtl/common/alf_ram_1r1w.sv \
                rtl/common/alf_ram_sp.sv $(shell cat rtl/front/front.f)
RATE_REC_TB := dv/model/alf_model_dpi_pkg.sv dv/unit/rate_rec/tb_rate_rec.sv
# Progress property of the unit proof, bound into the LLR-stream matcher
RATE_REC_TB += dv/formal/stream_match/alf_stream_match_props.sv dv/formal/stream_match/alf_stream_match_bind.sv
RATE_REC_C := $(shell grep -L "^int main" dv/model/*.c)
RATE_REC_VFLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
                   -O2 -j 2 $(TB_SPLIT) $(TB_OPT) -CFLAGS -I$(abspath dv/model) dv/unit/rate_rec/lint.vlt

.PHONY: rate-rec-test rate-rec-lint

rate-rec-lint:
	@echo "rate-rec-lint: verilator and slang"
	verilator --lint-only -Wall dv/unit/rate_rec/lint.vlt $(RATE_REC_RTL) --top-module alf_rate_rec
	verilator --lint-only -Wall dv/unit/rate_rec/lint.vlt rtl/common/alf_pkg.sv rtl/common/alf_ram_sp.sv \
	  rtl/front/alf_loader_map.sv rtl/front/alf_loader_sel_copy.sv rtl/front/alf_chan_loader.sv \
	  --top-module alf_chan_loader
	slang -q $(RATE_REC_RTL) --top alf_rate_rec --top alf_chan_loader

$(RATE_REC_BUILD)/Vtb_rate_rec: $(RATE_REC_RTL) $(RATE_REC_TB) $(RATE_REC_C) dv/unit/rate_rec/rate_rec.mk
	@mkdir -p $(RATE_REC_BUILD)
	@echo "rate-rec: building the testbench"
	verilator $(RATE_REC_VFLAGS) $(COV_VFLAGS) --Mdir $(RATE_REC_BUILD) --top-module tb_rate_rec \
	  $(RATE_REC_RTL) $(RATE_REC_TB) $(abspath $(RATE_REC_C)) -o Vtb_rate_rec \
	  > $(RATE_REC_BUILD)/build.log 2>&1 || { tail -40 $(RATE_REC_BUILD)/build.log; exit 1; }

rate-rec-test: $(RATE_REC_BUILD)/Vtb_rate_rec
	@set -e; total_pass=0; total_fail=0; \
	mkdir -p $(COV_DIR)/rate-rec-test; \
	for seed in $(RATE_REC_SEEDS); do \
	  echo "rate-rec: running seed $$seed"; \
	  $(RATE_REC_BUILD)/Vtb_rate_rec +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(SIM_ARGS) \
	    $(call cov_file,rate-rec-test,seed$$seed) \
	    | tee $(RATE_REC_BUILD)/seed$$seed.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(RATE_REC_BUILD)/seed$$seed.log | tail -1); \
	  if [ -z "$$line" ]; then echo "seed $$seed did not finish"; total_fail=$$((total_fail + 1)); continue; fi; \
	  total_pass=$$((total_pass + $$(echo $$line | cut -d' ' -f1))); \
	  total_fail=$$((total_fail + $$(echo $$line | cut -d' ' -f3))); \
	done; \
	echo "$$total_pass passed, $$total_fail failed"; \
	test $$total_fail -eq 0
