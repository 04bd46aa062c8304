# Output packer unit test

include dv/coverage/coverage.mk
include dv/verilator.mk

PACKER_BUILD ?= build/hostaxi/packer
PACKER_SEEDS ?= 1 2
PACKER_SRCS = dv/unit/axi/waivers.vlt $(shell sed 's/^-f //' rtl/common/common.f) \
  $(shell cat rtl/axi/axi.f rtl/out/out.f) dv/unit/axi/axi_mem_model.sv dv/unit/packer/tb_packer.sv

.PHONY: packer-test packer-build

packer-build: $(PACKER_BUILD)/Vtb_packer

$(PACKER_BUILD)/Vtb_packer: $(PACKER_SRCS)
	@echo "Building output packer testbench"
	@mkdir -p $(PACKER_BUILD)
	verilator --binary $(COV_VFLAGS) --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
	  --build-jobs 2 $(TB_SPLIT) $(TB_OPT) --top-module tb_packer -Mdir $(PACKER_BUILD) -o Vtb_packer $(PACKER_SRCS) \
	  > $(PACKER_BUILD).build.log 2>&1 || (cat $(PACKER_BUILD).build.log; exit 1)

packer-test: $(PACKER_BUILD)/Vtb_packer
	@total_pass=0; total_fail=0; \
	mkdir -p $(COV_DIR)/packer-test; \
	for seed in $(PACKER_SEEDS); do \
	  echo "Running output packer test, seed $$seed"; \
	  $(PACKER_BUILD)/Vtb_packer +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(SIM_ARGS) \
	    $(call cov_file,packer-test,seed$$seed) \
	    > $(PACKER_BUILD).seed$$seed.log 2>&1; \
	  grep -E 'FAIL|Error|done' $(PACKER_BUILD).seed$$seed.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(PACKER_BUILD).seed$$seed.log | tail -1); \
	  if [ -z "$$line" ]; then echo "seed $$seed did not finish"; total_fail=$$((total_fail + 1)); continue; fi; \
	  echo "seed $$seed: $$line"; \
	  total_pass=$$((total_pass + $$(echo $$line | cut -d' ' -f1))); \
	  total_fail=$$((total_fail + $$(echo $$line | cut -d' ' -f3))); \
	done; \
	echo "$$total_pass passed, $$total_fail failed"; \
	test $$total_fail -eq 0
