`verilator_config
// Shared constants and helpers of the packages are not all used by one unit
lint_off -rule UNUSEDPARAM -file "*/alf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/alf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/alf_enc_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/alf_enc_pkg.sv"
// An encode job uses only the fields of the code, and pass 2 reads only part of its context
lint_off -rule UNUSEDSIGNAL -file "*/alf_encoder.sv" -match "*'job'*"
lint_off -rule UNUSEDSIGNAL -file "*/alf_enc_pass2.sv" -match "*'ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/alf_enc_pass2.sv" -match "*'item_c2'*"
lint_off -rule UNUSEDSIGNAL -file "*/alf_enc_pass2.sv" -match "*'compact_out'*"
// Assertions disable on the asynchronous reset, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
// Each stream leaves open the matcher outputs that its own table fields make redundant
lint_off -rule PINCONNECTEMPTY -file "*/alf_rate_rec.sv"
lint_off -rule PINCONNECTEMPTY -file "*/alf_enc_match.sv"
// The beat path of the bit stream reads only the buffer number of its entry
lint_off -rule UNUSEDSIGNAL -file "*/alf_enc_match.sv" -match "*'item_entry'*"
