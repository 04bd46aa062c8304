`verilator_config
// Shared constants of the package are not all used by every build
lint_off -rule UNUSEDPARAM -file "*/alf_pkg.sv"
