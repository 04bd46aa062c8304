`verilator_config
// Shared constants and helpers of the package are not all used by one unit
lint_off -rule UNUSEDPARAM -file "*/alf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/alf_pkg.sv"
// Assertions disable on the asynchronous reset, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
// Each stream leaves open the matcher outputs that its own table fields make redundant
lint_off -rule PINCONNECTEMPTY -file "*/alf_rate_rec.sv"
lint_off -rule PINCONNECTEMPTY -file "*/alf_enc_match.sv"
