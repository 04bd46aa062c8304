# Parallel CRC unit test


include dv/coverage/coverage.mk
include dv/verilator.mk
SHELL := /bin/bash
CRC_BUILD ?= build/ilv/crc
CRC_SEED ?= 1

CRC_VFLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
              --timescale 1ns/1ps --build-jobs 2 $(TB_SPLIT) $(TB_OPT) dv/unit/ilv/lint.vlt
CRC_RTL := rtl/common/alf_pkg.sv rtl/common/alf_crc_par.sv
CRC_TB := dv/unit/crc/alf_crc_tb.sv

.PHONY: crc-test crc-lint

crc-lint:
	@echo "crc-lint: verilator and slang"
	verilator --lint-only -Wall dv/unit/ilv/lint.vlt $(CRC_RTL) --top-module alf_crc_par
	slang -q $(CRC_RTL) --top alf_crc_par

$(CRC_BUILD)/Valf_crc_tb: $(CRC_RTL) $(CRC_TB) dv/unit/crc/crc.mk
	@mkdir -p $(CRC_BUILD)
	@echo "crc: building the testbench"
	verilator $(CRC_VFLAGS) $(COV_VFLAGS) --Mdir $(CRC_BUILD) --top-module alf_crc_tb $(CRC_RTL) $(CRC_TB) \
	  -o Valf_crc_tb > $(CRC_BUILD)/build.log 2>&1 || { tail -40 $(CRC_BUILD)/build.log; exit 1; }

crc-test: $(CRC_BUILD)/Valf_crc_tb
	@echo "crc: running with seed $(CRC_SEED)"
	@mkdir -p $(COV_DIR)/crc-test
	$(CRC_BUILD)/Valf_crc_tb +verilator+seed+$(CRC_SEED) +verilator+rand+reset+2 $(SIM_ARGS) +seed=$(CRC_SEED) \
	  $(call cov_file,crc-test,seed$(CRC_SEED)) \
	  | tee $(CRC_BUILD)/run.log
	@grep -q "^[0-9]* passed, 0 failed$$" $(CRC_BUILD)/run.log
