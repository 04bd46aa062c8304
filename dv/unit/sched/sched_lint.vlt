`verilator_config
// The shared package defines constants for every unit, so most are unused in any one build
lint_off -rule UNUSEDPARAM -file "*alf_pkg.sv"
// rate_of takes a whole parameter set and reads one rate entry of it
lint_off -rule UNUSEDSIGNAL -file "*alf_pkg.sv" -match "*'ps'*"
