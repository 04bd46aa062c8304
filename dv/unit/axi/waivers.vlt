`verilator_config
// The shared package holds constants and helpers for every unit, most of them unused in any one unit
lint_off -rule UNUSEDPARAM -file "*rtl/common/alf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/alf_pkg.sv"
// Assertions sample the asynchronous reset in their disable condition
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"
