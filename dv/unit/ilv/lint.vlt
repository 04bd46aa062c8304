`verilator_config
// Shared constants of the package are not all used by every build
lint_off -rule UNUSEDPARAM -file "*/alf_pkg.sv"
// Helper functions of the package take whole structs and read only some fields
lint_off -rule UNUSEDSIGNAL -file "*/alf_pkg.sv"
// The reset is asynchronous in the logic and a disable condition in the assertions
lint_off -rule SYNCASYNCNET -file "*" -match "*: 'rst_n'"
