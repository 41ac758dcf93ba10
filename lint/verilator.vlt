`verilator_config

// A checker reads its reset in disable iff, which Verilator counts as a
// synchronous use of a net that the flops use as an asynchronous reset. It names
// one synchronous use per net, the first it finds, so each waiver below holds
// only for a reset net that it names here and while that use is in a checker.
//
// Internal reset, named by the output flop of the reset synchronizer
lint_off -rule SYNCASYNCNET -file "*/lib/ptr_rst_sync.sv" -match "*'ptr_top.u_rst_sync.rst_second_q'*Location of async usage*rtl/chk/ptr_*_chk.sv:*Location of sync usage*"

// Reset pin, which clears the FIFOs behind the output ports
lint_off -rule SYNCASYNCNET -file "*/ptr_top.sv" -match "*'rst_ni'*Location of async usage*rtl/chk/ptr_*_chk.sv:*Location of sync usage*"

// Reset ports of the library modules that are linted alone with their checkers
lint_off -rule SYNCASYNCNET -file "*/lib/ptr_fifo.sv" -match "*'rst_ni'*Location of async usage*rtl/chk/ptr_*_chk.sv:*Location of sync usage*"
lint_off -rule SYNCASYNCNET -file "*/lib/ptr_ram_nr1w.sv" -match "*'rst_ni'*Location of async usage*rtl/chk/ptr_*_chk.sv:*Location of sync usage*"

// The internal reset is also read as data by the port registers that the reset
// pin clears and the internal reset holds clear: ready_q in ptr_ing and ptr_xrp,
// the handshake registers of ptr_csr_axi, ptr_dec, ptr_dec_ntc and ptr_aud, and
// the clear of the audit address FIFO. Verilator finds a checker first, so these
// uses need no waiver, and a new use of that net is not reported either.

// The packages hold constants for every unit and both builds, and a build or
// a unit linted alone uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/ptr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ptr_cfg_pkg.sv"

// A staged update carries its kind and index next to the data words, and the
// record decoders read only the data words.
lint_off -rule UNUSEDSIGNAL -file "*/ptr_pkg.sv" -match "*'update'*"
