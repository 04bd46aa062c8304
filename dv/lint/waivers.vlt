`verilator_config
// Shared constants of the package are not all used by every build
lint_off -rule UNUSEDPARAM -file "*/alf_pkg.sv"
// The encoder is not built yet, so its inputs at the top level are unused
lint_off -rule UNUSEDSIGNAL -file "*/alf_top.sv" -match "*bit_req_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/alf_top.sv" -match "*s_bit_t*"
lint_off -rule UNUSEDSIGNAL -file "*/alf_top.sv" -match "*m_cod_tready*"
// Assertions use the asynchronous reset in their disable condition
lint_off -rule SYNCASYNCNET
// Helper functions of the package take whole structs and read only some fields
lint_off -rule UNUSEDSIGNAL -file "*/alf_pkg.sv"
