# Encoder unit test


include dv/coverage/coverage.mk
include dv/verilator.mk
SHELL := /bin/bash
ENC_BUILD ?= build/enc
ENC_MACRO_BUILD ?= build/enc-macro
ENC_SEEDS ?= 1 2
ENC_MODEL ?= dv/model

ENC_RTL := rtl/common/alf_pkg.sv rtl/common/alf_fifo.sv rtl/common/alf_stream_match.sv rtl/common/alf_ram_1r1w.sv $(shell cat rtl/enc/enc.f)
ENC_TB := $(ENC_MODEL)/alf_model_dpi_pkg.sv dv/unit/enc/tb_enc.sv
# Progress property of the unit proof, bound into the bit-stream matcher
ENC_TB += dv/formal/stream_match/alf_stream_match_props.sv dv/formal/stream_match/alf_stream_match_bind.sv
# Request table and buffer ownership properties of the encoder proof, bound into the encoder
ENC_TB += dv/formal/enc_table/alf_enc_table_props.sv dv/formal/enc_table/alf_enc_table_bind.sv
ENC_C := $(shell grep -L "^int main" $(ENC_MODEL)/*.c)
# An elaboration check of the RTL ($error in a generate block) stops the build
ENC_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERERROR \
              --x-assign unique --x-initial unique \
              -O2 -j 2 $(TB_SPLIT) $(TB_OPT) -CFLAGS -I$(abspath $(ENC_MODEL)) dv/unit/enc/lint.vlt

.PHONY: enc-test enc-lint

enc-lint:
	@echo "enc-lint: verilator and slang"
	verilator --lint-only -Wall dv/unit/enc/lint.vlt $(ENC_RTL) --top-module alf_encoder
	slang -q $(ENC_RTL) --top alf_encoder

$(ENC_BUILD)/Vtb_enc: $(ENC_RTL) $(ENC_TB) $(ENC_C) dv/unit/enc/enc.mk
	@mkdir -p $(ENC_BUILD)
	@echo "enc: building the testbench"
	verilator $(ENC_VFLAGS) $(COV_VFLAGS) --Mdir $(ENC_BUILD) --top-module tb_enc \
	  $(ENC_RTL) $(ENC_TB) $(abspath $(ENC_C)) -o Vtb_enc \
	  > $(ENC_BUILD)/build.log 2>&1 || { tail -40 $(ENC_BUILD)/build.log; exit 1; }

enc-test: $(ENC_BUILD)/Vtb_enc
	@set -e; total_pass=0; total_fail=0; \
	mkdir -p $(COV_DIR)/enc-test; \
	for seed in $(ENC_SEEDS); do \
	  echo "enc: running seed $$seed"; \
	  $(ENC_BUILD)/Vtb_enc +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(SIM_ARGS) \
	    $(call cov_file,enc-test,seed$$seed) \
	    | tee $(ENC_BUILD)/seed$$seed.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(ENC_BUILD)/seed$$seed.log | tail -1); \
	  if [ -z "$$line" ]; then echo "seed $$seed did not finish"; total_fail=$$((total_fail + 1)); continue; fi; \
	  total_pass=$$((total_pass + $$(echo $$line | cut -d' ' -f1))); \
	  total_fail=$$((total_fail + $$(echo $$line | cut -d' ' -f3))); \
	done; \
	echo "$$total_pass passed, $$total_fail failed"; \
	test $$total_fail -eq 0

# Macro variant: the RAM wrappers map onto the macro models
ifdef ALF_RAM_MACROS
ENC_VFLAGS += -f dv/ram/ram.f
endif

.PHONY: enc-test-macro
enc-test-macro:
	$(MAKE) --no-print-directory -f dv/unit/enc/enc.mk enc-test ALF_RAM_MACROS=1 ENC_BUILD=$(ENC_MACRO_BUILD) COV_VFLAGS=
