# Top-level testbench build and runs

TB_BUILD ?= build/tb
TB_QUICK_TESTS := regs smoke masks k_invalid desc_checks p_not_coprime dr3_crc_poly dr6_et \
	ilv_collision input_short input_stall input_long input_tuser_change input_mislabel \
	input_bad_check input_skip input_late input_unknown input_unanswered lead_time \
	dr1_reorder dr8_slow_bresp priority pset_rewrite reset_traffic bus_error random
TB_SEED ?= 1

TB_SOURCES := dv/model/alf_model_dpi_pkg.sv dv/tb/alf_regs_pkg.sv \
	dv/tb/alf_ctl_if.sv dv/tb/alf_axil_if.sv dv/tb/alf_axi_if.sv dv/tb/alf_stream_if.sv \
	dv/tb/alf_tb_pkg.sv dv/tb/alf_tb_top.sv
TB_MODEL_MAINS := dv/model/test_model.c dv/model/alf_fer.c
TB_MODEL_MAINS += dv/model/test_model_enc.c
TB_C_SOURCES := $(filter-out $(TB_MODEL_MAINS),$(wildcard dv/model/*.c)) dv/tb/alf_regs_dpi.c

TB_VFLAGS := --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
	dv/lint/waivers.vlt dv/tb/tb_waivers.vlt --x-assign unique --x-initial unique \
	--top-module alf_tb_top -f rtl/alf.f -Idv/tb -Irtl/common \
	-CFLAGS "-O1 -I$(CURDIR)/dv/model -I$(CURDIR)/sw" -j 4

.PHONY: tb-build tb-build-ship tb-test tb-ship tb-campaign

$(TB_BUILD)/small/Valf_tb_top: dv/tb/tb.mk $(wildcard dv/tb/*.svh) $(TB_SOURCES) $(TB_C_SOURCES) $(shell find rtl -name '*.sv' -o -name '*.f')
	verilator $(TB_VFLAGS) --Mdir $(TB_BUILD)/small $(TB_SOURCES) $(TB_C_SOURCES) \
		> $(TB_BUILD)/build_small.log 2>&1 || (tail -40 $(TB_BUILD)/build_small.log; exit 1)

$(TB_BUILD)/ship/Valf_tb_top: dv/tb/tb.mk $(wildcard dv/tb/*.svh) $(TB_SOURCES) $(TB_C_SOURCES) $(shell find rtl -name '*.sv' -o -name '*.f')
	verilator $(TB_VFLAGS) +define+ALF_TB_SHIP --Mdir $(TB_BUILD)/ship $(TB_SOURCES) \
		$(TB_C_SOURCES) > $(TB_BUILD)/build_ship.log 2>&1 || (tail -40 $(TB_BUILD)/build_ship.log; exit 1)

tb-build: | $(TB_BUILD)
	$(MAKE) -f dv/tb/tb.mk $(TB_BUILD)/small/Valf_tb_top

tb-build-ship: | $(TB_BUILD)
	$(MAKE) -f dv/tb/tb.mk $(TB_BUILD)/ship/Valf_tb_top

$(TB_BUILD):
	mkdir -p $@

tb-test: tb-build
	dv/tb/run_tests.sh $(TB_BUILD)/small/Valf_tb_top $(TB_BUILD)/logs $(TB_SEED) $(TB_QUICK_TESTS)

tb-ship: tb-build-ship
	dv/tb/run_tests.sh $(TB_BUILD)/ship/Valf_tb_top $(TB_BUILD)/logs_ship $(TB_SEED) ship_smoke throughput

tb-campaign: tb-build
	TB_EXTRA="+jobs=2000" dv/tb/run_tests.sh $(TB_BUILD)/small/Valf_tb_top $(TB_BUILD)/logs_campaign \
		$(TB_SEED) random
