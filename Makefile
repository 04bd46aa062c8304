# Allegheny-FEC build and test entry points

SHELL := /bin/bash
BUILD ?= build
export TMPDIR ?= /tmp

RTL_F := rtl/alf.f
LINT_WAIVERS := dv/lint/waivers.vlt

UNIT_TESTS := \
	dv/model/model.mk:model-test \
	dv/unit/crc/crc.mk:crc-test \
	dv/unit/ilv/ilv.mk:ilv-test \
	dv/unit/lane/lane.mk:lane-test \
	dv/unit/engine/engine.mk:engine-test \
	dv/unit/rate_rec/rate_rec.mk:rate-rec-test \
	dv/unit/loader/loader.mk:loader-test \
	dv/unit/axi/axi.mk:axi-test \
	dv/unit/sched/sched.mk:sched-test

.PHONY: all ci lint elab test unit-test top-test fer synth-lane synth-bank-net lane-formal tb-ship tb-campaign clean

all: ci

ci: lint elab test

# Verilator and slang on the shipped and the reduced configuration
lint:
	@echo "lint: verilator, shipped configuration"
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_F) --top-module alf_top
	@echo "lint: verilator, reduced configuration"
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_F) dv/lint/alf_top_small.sv --top-module alf_top_small
	@echo "lint: slang, both configurations"
	slang --quiet -Weverything -Wno-unused-param -f $(RTL_F) dv/lint/alf_top_small.sv --top alf_top --top alf_top_small
	@echo "lint: passed"

# Yosys reads the whole design and checks its structure
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: passed"

test: unit-test top-test

unit-test:
	@set -e; for entry in $(UNIT_TESTS); do \
	  file=$${entry%%:*}; target=$${entry##*:}; \
	  echo "test: $$target"; \
	  $(MAKE) --no-print-directory -f $$file $$target; \
	done

top-test:
	$(MAKE) --no-print-directory -f dv/tb/tb.mk tb-test

tb-ship:
	$(MAKE) --no-print-directory -f dv/tb/tb.mk tb-ship

tb-campaign:
	$(MAKE) --no-print-directory -f dv/tb/tb.mk tb-campaign

fer:
	$(MAKE) --no-print-directory -f dv/model/model.mk fer

lane-formal:
	$(MAKE) --no-print-directory -f dv/unit/lane/lane.mk lane-formal

synth-lane:
	$(MAKE) --no-print-directory -f dv/unit/lane/lane.mk synth-lane

synth-bank-net:
	$(MAKE) --no-print-directory -f dv/unit/ilv/ilv.mk synth-bank-net

clean:
	rm -rf $(BUILD)
