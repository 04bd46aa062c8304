# Coverage instrumentation of the testbench builds

# Every test build carries line, branch and covergroup counters; set COV_VFLAGS empty to build without
COV_DIR ?= build/coverage
COV_VFLAGS ?= --coverage-line --coverage-user

# Data file of one run, named by its test target and run
cov_file = +verilator+coverage+file+$(COV_DIR)/$(1)/$(2).dat
