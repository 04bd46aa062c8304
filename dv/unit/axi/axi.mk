# AXI master unit test

include dv/coverage/coverage.mk
include dv/verilator.mk

AXI_BUILD ?= build/hostaxi/axi
AXI_SEEDS ?= 1 2 3
AXI_SRCS = dv/unit/axi/waivers.vlt $(shell sed 's/^-f //' rtl/common/common.f) \
  $(shell cat rtl/axi/axi.f) dv/unit/axi/axi_mem_model.sv dv/unit/axi/tb_axi.sv
# Port properties of the unit proof, bound into the master
AXI_SRCS += dv/formal/axi_master/alf_axi_master_props.sv dv/formal/axi_master/alf_axi_master_bind.sv

.PHONY: axi-test axi-build

axi-build: $(AXI_BUILD)/Vtb_axi

$(AXI_BUILD)/Vtb_axi: $(AXI_SRCS)
	@echo "Building AXI master testbench"
	@mkdir -p $(AXI_BUILD)
	verilator --binary $(COV_VFLAGS) --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
	  --build-jobs 2 $(TB_SPLIT) $(TB_OPT) --top-module tb_axi -Mdir $(AXI_BUILD) -o Vtb_axi $(AXI_SRCS) > $(AXI_BUILD).build.log 2>&1 \
	  || (cat $(AXI_BUILD).build.log; exit 1)

axi-test: $(AXI_BUILD)/Vtb_axi
	@total_pass=0; total_fail=0; \
	mkdir -p $(COV_DIR)/axi-test; \
	for seed in $(AXI_SEEDS); do \
	  echo "Running AXI master test, seed $$seed"; \
	  $(AXI_BUILD)/Vtb_axi +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(SIM_ARGS) \
	    $(call cov_file,axi-test,seed$$seed) \
	    > $(AXI_BUILD).seed$$seed.log 2>&1; \
	  grep -E 'FAIL|Error|phase|^[0-9]+ reads' $(AXI_BUILD).seed$$seed.log | head -40; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(AXI_BUILD).seed$$seed.log | tail -1); \
	  if [ -z "$$line" ]; then echo "seed $$seed did not finish"; total_fail=$$((total_fail + 1)); continue; fi; \
	  echo "seed $$seed: $$line"; \
	  total_pass=$$((total_pass + $$(echo $$line | cut -d' ' -f1))); \
	  total_fail=$$((total_fail + $$(echo $$line | cut -d' ' -f3))); \
	done; \
	echo "$$total_pass passed, $$total_fail failed"; \
	test $$total_fail -eq 0
