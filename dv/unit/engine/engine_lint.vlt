`verilator_config
// Assertions sample rst_n in their disable condition, beside the asynchronous flop resets
lint_off -rule SYNCASYNCNET -file "*rtl/*"
// Shared constants and helpers of the package are not all used by every build
lint_off -rule UNUSEDPARAM -file "*alf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*alf_pkg.sv"
