`verilator_config
// Shared package constants serve other units
lint_off -rule UNUSEDPARAM -file "*rtl/common/alf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/alf_pkg.sv"
// Assertions sample the asynchronous reset through disable iff
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
