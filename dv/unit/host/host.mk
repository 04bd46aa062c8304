# Host register and statistics unit test

include dv/coverage/coverage.mk
include dv/verilator.mk

HOST_BUILD ?= build/hostaxi/host
HOST_SEEDS ?= 1 2
HOST_SRCS = dv/unit/axi/waivers.vlt $(shell sed 's/^-f //' rtl/common/common.f) \
  $(shell cat rtl/host/host.f) dv/unit/host/tb_host.sv
# Port properties of the unit proof, bound into the register file
HOST_SRCS += dv/formal/host_regs/alf_host_regs_props.sv dv/formal/host_regs/alf_host_regs_bind.sv

.PHONY: host-test host-build

host-build: $(HOST_BUILD)/Vtb_host

$(HOST_BUILD)/Vtb_host: $(HOST_SRCS)
	@echo "Building host register testbench"
	@mkdir -p $(HOST_BUILD)
	verilator --binary $(COV_VFLAGS) --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
	  --build-jobs 2 $(TB_SPLIT) $(TB_OPT) --top-module tb_host -Mdir $(HOST_BUILD) -o Vtb_host $(HOST_SRCS) \
	  > $(HOST_BUILD).build.log 2>&1 || (cat $(HOST_BUILD).build.log; exit 1)

host-test: $(HOST_BUILD)/Vtb_host
	@total_pass=0; total_fail=0; \
	mkdir -p $(COV_DIR)/host-test; \
	for seed in $(HOST_SEEDS); do \
	  echo "Running host register test, seed $$seed"; \
	  $(HOST_BUILD)/Vtb_host +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(SIM_ARGS) \
	    $(call cov_file,host-test,seed$$seed) \
	    > $(HOST_BUILD).seed$$seed.log 2>&1; \
	  grep -E 'FAIL|Error|^\[' $(HOST_BUILD).seed$$seed.log | head -40; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(HOST_BUILD).seed$$seed.log | tail -1); \
	  if [ -z "$$line" ]; then echo "seed $$seed did not finish"; total_fail=$$((total_fail + 1)); continue; fi; \
	  echo "seed $$seed: $$line"; \
	  total_pass=$$((total_pass + $$(echo $$line | cut -d' ' -f1))); \
	  total_fail=$$((total_fail + $$(echo $$line | cut -d' ' -f3))); \
	done; \
	echo "$$total_pass passed, $$total_fail failed"; \
	test $$total_fail -eq 0
