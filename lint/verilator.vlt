`verilator_config

// Bound checkers read the reset in disable iff, which Verilator counts as a
// synchronous use next to the asynchronous reset of the flops. Only assertions
// read it that way, so no logic is built from it. Inside ptr_top the warning
// names the output flop of the reset synchronizer, outside it the port.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*/ptr_rst_sync.sv" -match "*u_rst_sync.rst_second_q*"
