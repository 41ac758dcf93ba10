`verilator_config

// Bound checkers read the reset in disable iff, which Verilator counts as a
// synchronous use next to the asynchronous reset of the flops. Only assertions
// read it that way, so no logic is built from it. Inside ptr_top the warning
// names the output flop of the reset synchronizer, outside it the port.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*/ptr_rst_sync.sv" -match "*u_rst_sync.rst_second_q*"

// The packages hold constants for every unit and both builds, and a build or
// a unit linted alone uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/ptr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ptr_cfg_pkg.sv"

// A staged update carries its kind and index next to the data words, and the
// record decoders read only the data words.
lint_off -rule UNUSEDSIGNAL -file "*/ptr_pkg.sv" -match "*'update'*"
