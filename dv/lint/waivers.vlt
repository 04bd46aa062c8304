`verilator_config
// Shared constants of the package are not all used by every build
lint_off -rule UNUSEDPARAM -file "*/alf_pkg.sv"
// Assertions use the asynchronous reset in their disable condition
lint_off -rule SYNCASYNCNET
// Helper functions of the package take whole structs and read only some fields
lint_off -rule UNUSEDSIGNAL -file "*/alf_pkg.sv"
// An encode job uses only the fields of the code, not those of decoding
lint_off -rule UNUSEDSIGNAL -file "*/alf_encoder.sv" -match "*'job'*"
// Pass 2 keeps a whole job context and pipeline item, and the packer reads only some fields
lint_off -rule UNUSEDSIGNAL -file "*/alf_enc_pass2.sv" -match "*'ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/alf_enc_pass2.sv" -match "*'item_c2'*"
// The last compaction stage leaves its keep and shift outputs unread
lint_off -rule UNUSEDSIGNAL -file "*/alf_enc_pass2.sv" -match "*'compact_out'*"
// Trellis helper functions of the encoder package take whole words and read only some bits
lint_off -rule UNUSEDSIGNAL -file "*/alf_enc_pkg.sv"
// Each stream leaves open the matcher outputs that its own table fields make redundant
lint_off -rule PINCONNECTEMPTY -file "*/alf_rate_rec.sv"
lint_off -rule PINCONNECTEMPTY -file "*/alf_enc_match.sv"
// The beat path of the bit stream reads only the buffer number of its entry
lint_off -rule UNUSEDSIGNAL -file "*/alf_enc_match.sv" -match "*'item_entry'*"
