# Top-level testbench build and runs

include dv/coverage/coverage.mk
include dv/verilator.mk

TB_BUILD ?= build/tb
TB_QUICK_TESTS := regs smoke masks k_invalid desc_checks p_not_coprime dr3_crc_poly dr6_et \
	ilv_collision input_short input_stall input_long input_tuser_change input_mislabel \
	input_bad_check input_skip input_late input_unknown input_unanswered lead_time \
	dr1_reorder dr8_slow_bresp priority pset_rewrite reset_traffic bus_error random
TB_QUICK_TESTS += enc_mixed enc_full_beats enc_closed_loop enc_stall enc_tuser_change enc_mislabel enc_unknown \
	enc_short enc_long enc_backpressure enc_reset enc_collision enc_throughput harq_chase harq_ir harq_saturation \
	harq_mismatch harq_dr4 harq_dr5 harq_back_to_back harq_order harq_bus_error harq_backpressure \
	harq_reset
TB_QUICK_TESTS += cov_sweep cov_crc_miss cov_early_stop cov_reset_busy cov_harq_kinds cov_regs_checks
TB_QUICK_TESTS += match_timer match_last_cycle match_packet_end match_id_wrap match_enc_long \
	match_id_reuse
TB_QUICK_TESTS += gate
TB_QUICK_TESTS += sr4_epoch sr9_reset_store hs12_overlap desc_rewrite cq_full queue_disable \
	store_same_dst drop_both sr3_timeout_write sr5_long_rest sr1_reset_epoch sr1_reset_epoch_bits
TB_QUICK_TESTS += rep_closed_loop rep_harq_scale rep_late rep_late_label rep_late_bits rep_straddle \
	rep_short_long enc_throughput_rep
TB_QUICK_TESTS += harq4_chase harq4_saturation harq4_levels harq4_mismatch harq4_dr4 harq4_dr5 harq4_bus_error \
	harq4_reset harq4_reset_store harq_fmt_alternate harq_fmt_invalid harq_fmt_desc harq_fmt_mixed
TB_QUICK_TESTS += duo_closed_loop duo_alternate duo_harq duo_checks duo_erasure duo_saturated \
	duo_reset_decode duo_reset_encode enc_throughput_duo
TB_QUICK_TESTS += ilv_binary_check lead_time_max
TB_SEED ?= 1

# Seeds of the random initial state for the reset check, beside the one of the quick tests
TB_INIT_SEEDS := 2 3 4 5 6

TB_SHIP_TESTS := ship_smoke throughput throughput_rep2 throughput_rep4 campaign
TB_SHIP_TESTS += duo_checks throughput_duo throughput_duo_1152
TB_SHIP_TESTS += r8_sizes r8_et r8_alternate
TB_SHIP_CAMPAIGN_JOBS ?= 200
TB_CAMPAIGN_SEEDS := 1 2 3 4
TB_CAMPAIGN_JOBS ?= 500

# Total the summaries of several runs; a missing summary counts as a failure
tb_sum = { for dir in $(1); do cat $$dir/summary.txt 2>/dev/null || echo "0 passed, 1 failed"; done; } | \
	awk '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3} END {printf "%d passed, %d failed\n", p, f; exit f > 0}'

TB_SOURCES := dv/model/alf_model_dpi_pkg.sv dv/tb/alf_regs_pkg.sv dv/tb/alf_tb_pkg.sv \
	dv/tb/alf_ctl_if.sv dv/tb/alf_axil_if.sv dv/tb/alf_axi_if.sv dv/tb/alf_stream_if.sv \
	dv/tb/alf_tb_top.sv
TB_MODEL_MAINS := dv/model/test_model.c dv/model/alf_fer.c
TB_MODEL_MAINS += dv/model/test_model_enc.c
TB_C_SOURCES := $(filter-out $(TB_MODEL_MAINS),$(wildcard dv/model/*.c)) dv/tb/alf_regs_dpi.c

TB_JOBS ?= 2
TB_VFLAGS := --binary $(COV_VFLAGS) --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
	dv/lint/waivers.vlt dv/tb/tb_waivers.vlt --x-assign unique --x-initial unique \
	--top-module alf_tb_top -f rtl/alf.f -Idv/tb -Irtl/common \
	-CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/sw" -j $(TB_JOBS) $(TB_SPLIT) $(TB_OPT)

# Shipped build: each SISO lane is verilated and compiled once and reused by all 128 instances.
# It is built without coverage counters, which cost the reduced build 2.6 times its compile time.
# It takes about 6.5 minutes of CPU time, measured with the tb-build-ship target.
TB_SHIP_VFLAGS := $(TB_HIER) +define+ALF_TB_SHIP

.PHONY: tb-build tb-build-ship tb-test tb-ship tb-ship-harq tb-campaign

$(TB_BUILD)/small/Valf_tb_top: dv/tb/tb.mk $(wildcard dv/tb/*.svh) $(TB_SOURCES) $(TB_C_SOURCES) $(shell find rtl -name '*.sv' -o -name '*.f') \
		$(wildcard dv/ram/*.sv dv/ram/*.f)
	verilator $(TB_VFLAGS) --Mdir $(TB_BUILD)/small $(TB_SOURCES) $(TB_C_SOURCES) \
		> $(TB_BUILD)/build_small.log 2>&1 || (tail -40 $(TB_BUILD)/build_small.log; exit 1)

$(TB_BUILD)/ship/Valf_tb_top: dv/tb/tb.mk $(wildcard dv/tb/*.svh) $(TB_SOURCES) $(TB_C_SOURCES) $(shell find rtl -name '*.sv' -o -name '*.f')
	MAKEFLAGS= verilator $(filter-out $(COV_VFLAGS),$(TB_VFLAGS)) $(TB_SHIP_VFLAGS) --Mdir $(TB_BUILD)/ship $(TB_SOURCES) \
		$(TB_C_SOURCES) > $(TB_BUILD)/build_ship.log 2>&1 || (tail -40 $(TB_BUILD)/build_ship.log; exit 1)

tb-build: | $(TB_BUILD)
	$(MAKE) -f dv/tb/tb.mk $(TB_BUILD)/small/Valf_tb_top

tb-build-ship: | $(TB_BUILD)
	$(MAKE) -f dv/tb/tb.mk $(TB_BUILD)/ship/Valf_tb_top

$(TB_BUILD):
	mkdir -p $@

tb-test: tb-build
	@status=0; \
	export TB_COV_DIR=$(COV_DIR)/tb-test; \
	dv/tb/run_tests.sh $(TB_BUILD)/small/Valf_tb_top $(TB_BUILD)/logs $(TB_SEED) $(TB_QUICK_TESTS) || status=1; \
	for init in $(TB_INIT_SEEDS); do \
	  TB_INIT_SEED=$$init dv/tb/run_tests.sh $(TB_BUILD)/small/Valf_tb_top $(TB_BUILD)/logs_init_$$init \
	    $(TB_SEED) smoke || status=1; \
	done; \
	signatures=$$(grep -h '^port signature [0-9a-f]' $(TB_BUILD)/logs/smoke.log \
	  $(addsuffix /smoke.log,$(addprefix $(TB_BUILD)/logs_init_,$(TB_INIT_SEEDS))) 2>/dev/null); \
	if [ "$$(echo "$$signatures" | grep -c .)" -ne $(words 1 $(TB_INIT_SEEDS)) ] || \
	   [ "$$(echo "$$signatures" | sort -u | grep -c .)" -ne 1 ]; then \
	  echo "reset check: smoke left different output signatures from its initial states"; \
	  echo "$$signatures"; status=1; \
	else \
	  echo "reset check: smoke left one output signature from $(words 1 $(TB_INIT_SEEDS)) initial states"; \
	fi; \
	$(call tb_sum,$(TB_BUILD)/logs $(addprefix $(TB_BUILD)/logs_init_,$(TB_INIT_SEEDS))) && exit $$status

# Shipped build: smoke, throughput and a short campaign
tb-ship: tb-build-ship
	TB_EXTRA="+jobs=$(TB_SHIP_CAMPAIGN_JOBS)" dv/tb/run_tests.sh $(TB_BUILD)/ship/Valf_tb_top \
		$(TB_BUILD)/logs_ship $(TB_SEED) $(TB_SHIP_TESTS)

# Throughput with every job combining and storing HARQ, with write responses at once and late,
# with 4-bit buffers and with duo-binary blocks
TB_SHIP_HARQ_TESTS := throughput_harq throughput_harq_bresp throughput_harq4 throughput_harq_8to4 \
	throughput_duo_harq

tb-ship-harq: tb-build-ship
	dv/tb/run_tests.sh $(TB_BUILD)/ship/Valf_tb_top $(TB_BUILD)/logs_ship_harq $(TB_SEED) \
		$(TB_SHIP_HARQ_TESTS)

# Campaign seeds run side by side, each from the same initial state
tb-campaign: $(addprefix tb-campaign.,$(TB_CAMPAIGN_SEEDS))
	@$(call tb_sum,$(addprefix $(TB_BUILD)/logs_campaign_,$(TB_CAMPAIGN_SEEDS)))

tb-campaign.%: tb-build
	@TB_COV_DIR=$(COV_DIR)/tb-campaign TB_INIT_SEED=1 TB_TIMEOUT=1500 TB_EXTRA="+jobs=$(TB_CAMPAIGN_JOBS)" dv/tb/run_tests.sh \
		$(TB_BUILD)/small/Valf_tb_top $(TB_BUILD)/logs_campaign_$* $* campaign > /dev/null || true
	@cat $(TB_BUILD)/logs_campaign_$*/summary.txt

# Macro variant of the quick tests: the RAM wrappers map onto the macro models
ifdef ALF_RAM_MACROS
TB_VFLAGS += -f dv/ram/ram.f
endif

.PHONY: tb-test-macro
tb-test-macro:
	$(MAKE) --no-print-directory -f dv/tb/tb.mk tb-test ALF_RAM_MACROS=1 TB_BUILD=build/tb-macro COV_VFLAGS=
