# Decoder engine unit test, run from the repository root

include dv/coverage/coverage.mk
include dv/verilator.mk

ENGINE_BUILD := build/engine
ENGINE_TB := dv/unit/engine/tb_engine.sv
ENGINE_RTL_F := rtl/common/common.f rtl/lane/lane.f rtl/ilv/ilv.f rtl/engine/engine.f
ENGINE_RTL := $(shell cat $(ENGINE_RTL_F) 2>/dev/null)
ENGINE_MODEL_C := $(shell grep -L "^int main" dv/model/*.c)
ENGINE_VFLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
  -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-DECLFILENAME -Wno-BLKSEQ -Wno-WIDTHEXPAND \
  -Wno-WIDTHTRUNC -fno-inline -LDFLAGS -lm
ENGINE_SEED ?= 1
ENGINE_OPT := -CFLAGS "-O0 -I$(CURDIR)/dv/model" $(TB_OPT_NONE)

# Verilate and compile the SISO lane once for all instances of the four-lane builds. The 32-lane
# build stays flat, because it alone reaches one of the lane's branches.
ENGINE_HIER_VFLAGS := $(TB_HIER) dv/unit/engine/engine_hier.vlt

# Macro variant: the RAM wrappers map onto the macro models
ifdef ALF_RAM_MACROS
ENGINE_VFLAGS += -f dv/ram/ram.f
endif

.PHONY: engine-test engine-test-32 engine-test-8 engine-lint engine-test-macro

# Four lanes by default, the shipped 32 lanes as a separate target because its build is slower
engine-test: $(ENGINE_BUILD)/l4/Vtb_engine
	@mkdir -p $(COV_DIR)/engine-test
	$< +verilator+seed+$(ENGINE_SEED) +verilator+rand+reset+2 $(SIM_ARGS) +verilator+quiet \
	  $(call cov_file,engine-test,seed$(ENGINE_SEED)) | tee $(ENGINE_BUILD)/l4/test.log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(ENGINE_BUILD)/l4/test.log | tail -n 1 | grep -q ' 0 failed$$'

engine-test-32: $(ENGINE_BUILD)/l32/Vtb_engine
	@mkdir -p $(COV_DIR)/engine-test-32
	$< +verilator+seed+$(ENGINE_SEED) +verilator+rand+reset+2 $(SIM_ARGS) +verilator+quiet \
	  $(call cov_file,engine-test-32,seed$(ENGINE_SEED)) | tee $(ENGINE_BUILD)/l32/test.log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(ENGINE_BUILD)/l32/test.log | tail -n 1 | grep -q ' 0 failed$$'

# Eight lanes without coverage, the size at which the engine top is laid out; not part of make test
engine-test-8:
	$(MAKE) --no-print-directory -f dv/unit/engine/engine.mk build/engine-8/l8/Vtb_engine COV_VFLAGS= \
	  ENGINE_BUILD=build/engine-8
	build/engine-8/l8/Vtb_engine +verilator+seed+$(ENGINE_SEED) +verilator+rand+reset+2 $(SIM_ARGS) \
	  +verilator+quiet | tee build/engine-8/l8/test.log
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' build/engine-8/l8/test.log | tail -n 1 | grep -q ' 0 failed$$'

$(ENGINE_BUILD)/l4/Vtb_engine: ENGINE_HIER := $(ENGINE_HIER_VFLAGS)

# Compile the four-lane model optimized, because it then runs ten times faster for half again the
# compile time, and its mutant rows run far longer than they build
$(ENGINE_BUILD)/l4/Vtb_engine: ENGINE_OPT := -CFLAGS "-I$(CURDIR)/dv/model" $(TB_OPT)
$(ENGINE_BUILD)/l4/Vtb_engine: dv/unit/engine/engine_hier.vlt

$(ENGINE_BUILD)/l%/Vtb_engine: $(ENGINE_RTL) $(ENGINE_TB) $(ENGINE_MODEL_C) dv/model/alf_model_dpi_pkg.sv
	mkdir -p $(ENGINE_BUILD)/l$*
	MAKEFLAGS= verilator $(ENGINE_VFLAGS) $(ENGINE_OPT) $(COV_VFLAGS) -DTB_LANES=$* -Mdir $(ENGINE_BUILD)/l$* --top-module tb_engine \
	  -j 2 $(ENGINE_HIER) $(TB_SPLIT) $(ENGINE_RTL) dv/model/alf_model_dpi_pkg.sv $(ENGINE_TB) $(ENGINE_MODEL_C)

engine-lint:
	verilator --lint-only -Wall dv/unit/engine/engine_lint.vlt $(addprefix -f ,$(ENGINE_RTL_F)) \
	  --top-module alf_engine
	slang --top alf_engine $(addprefix -f ,$(ENGINE_RTL_F))

# Four lanes with the macro models
engine-test-macro:
	$(MAKE) --no-print-directory -f dv/unit/engine/engine.mk engine-test ALF_RAM_MACROS=1 COV_VFLAGS= \
	  ENGINE_BUILD=build/engine-macro
