# Interleaver address generator and bank network: unit test and timing run


include dv/coverage/coverage.mk
include dv/verilator.mk
SHELL := /bin/bash
ILV_BUILD ?= build/ilv
ILV_SEED ?= 1
BANK_NET_STAGE ?= finish

# The unrolled crossbars give large C++ files, so they are compiled without optimization
ILV_VFLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
              --timescale 1ns/1ps --build-jobs 2 $(TB_SPLIT) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
              -CFLAGS -I$(abspath dv/model) dv/unit/ilv/lint.vlt

ILV_RTL := rtl/common/alf_pkg.sv $(shell cat rtl/ilv/ilv.f)
ILV_TB := dv/model/alf_model_dpi_pkg.sv dv/unit/ilv/alf_ilv_tb.sv
ILV_C := $(shell grep -L "^int main" dv/model/*.c)

.PHONY: ilv-test ilv-lint synth-bank-net synth-bank-net-read synth-bank-net-write

ilv-lint:
	@echo "ilv-lint: verilator and slang"
	verilator --lint-only -Wall dv/unit/ilv/lint.vlt $(ILV_RTL) --top-module alf_ilv_agen
	verilator --lint-only -Wall dv/unit/ilv/lint.vlt $(ILV_RTL) --top-module alf_bank_net -GWRITE=0
	verilator --lint-only -Wall dv/unit/ilv/lint.vlt $(ILV_RTL) --top-module alf_bank_net -GWRITE=1
	slang -q $(ILV_RTL) --top alf_ilv_agen --top alf_bank_net

$(ILV_BUILD)/sim/Valf_ilv_tb: $(ILV_RTL) $(ILV_TB) $(ILV_C) dv/unit/ilv/ilv.mk
	@mkdir -p $(ILV_BUILD)/sim
	@echo "ilv: building the testbench"
	verilator $(ILV_VFLAGS) $(COV_VFLAGS) --Mdir $(ILV_BUILD)/sim --top-module alf_ilv_tb \
	  $(ILV_RTL) $(ILV_TB) $(abspath $(ILV_C)) -o Valf_ilv_tb > $(ILV_BUILD)/sim/build.log 2>&1 \
	  || { tail -40 $(ILV_BUILD)/sim/build.log; exit 1; }

ilv-test: $(ILV_BUILD)/sim/Valf_ilv_tb
	@echo "ilv: running with seed $(ILV_SEED)"
	@mkdir -p $(COV_DIR)/ilv-test
	$(ILV_BUILD)/sim/Valf_ilv_tb +verilator+seed+$(ILV_SEED) +verilator+rand+reset+2 $(SIM_ARGS) +seed=$(ILV_SEED) \
	  $(call cov_file,ilv-test,seed$(ILV_SEED)) \
	  | tee $(ILV_BUILD)/sim/run.log
	@grep -q "^[0-9]* passed, 0 failed$$" $(ILV_BUILD)/sim/run.log

# Stock OpenROAD flow, slow corner at 533 MHz, one run per direction
synth-bank-net: synth-bank-net-read synth-bank-net-write

synth-bank-net-read synth-bank-net-write: synth-bank-net-%:
	@test -n "$(FLOW_HOME)" || { echo "synth-bank-net: FLOW_HOME is not set"; exit 1; }
	@echo "synth-bank-net: $* direction, stage $(BANK_NET_STAGE)"
	@mkdir -p $(ILV_BUILD)/orfs
	$(MAKE) --no-print-directory -C $(FLOW_HOME) -f Makefile \
	  DESIGN_CONFIG=$(abspath syn/bank_net/config.mk) ALF_ROOT=$(abspath .) \
	  BANK_NET_WRITE=$(if $(filter write,$*),1,0) WORK_HOME=$(abspath $(ILV_BUILD)/orfs) \
	  $(BANK_NET_STAGE) > $(ILV_BUILD)/orfs/flow_$*.log 2>&1 \
	  || { tail -30 $(ILV_BUILD)/orfs/flow_$*.log; exit 1; }
	@bash syn/bank_net/report_slack.sh $(ILV_BUILD)/orfs $*
