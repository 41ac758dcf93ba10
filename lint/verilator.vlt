`verilator_config

// A checker reads its reset in disable iff, which Verilator counts as a
// synchronous use of a net that the flops use as an asynchronous reset. It names
// one synchronous use per net, the first it finds, so each of the next waivers
// holds only for the reset net that it names and while that use is in a checker.
//
// Internal reset, named by the output flop of the reset synchronizer
lint_off -rule SYNCASYNCNET -file "*/lib/ptr_rst_sync.sv" -match "*'ptr_top.u_rst_sync.rst_second_q'*Location of async usage*rtl/chk/ptr_*_chk.sv:*Location of sync usage*"

// Reset pin, which clears the FIFOs behind the output ports
lint_off -rule SYNCASYNCNET -file "*/ptr_top.sv" -match "*'rst_ni'*Location of async usage*rtl/chk/ptr_*_chk.sv:*Location of sync usage*"

// Reset ports of the library modules that are linted alone with their checkers
lint_off -rule SYNCASYNCNET -file "*/lib/ptr_fifo.sv" -match "*'rst_ni'*Location of async usage*rtl/chk/ptr_*_chk.sv:*Location of sync usage*"
lint_off -rule SYNCASYNCNET -file "*/lib/ptr_ram_nr1w.sv" -match "*'rst_ni'*Location of async usage*rtl/chk/ptr_*_chk.sv:*Location of sync usage*"

// The units are also linted alone without their checkers (lint/units.list), so
// that each unit's reset port is a net of its own. There the internal reset is
// read as data by the port registers, which the reset pin clears at once because
// the internal reset reaches the units only at the first clock edge. Each use is
// waived by the unit that holds the net and by the file and text of the use.
//
// Ingress tready, held low until the internal reset ends
lint_off -rule SYNCASYNCNET -file "*/ptr_ing.sv" -match "*'rst_ni'*Location of async usage*rtl/ptr_ing.sv:*Location of sync usage*ready_q <= rst_ni*"
// Execution report tready, held low until the internal reset ends
lint_off -rule SYNCASYNCNET -file "*/ptr_xrp.sv" -match "*'rst_ni'*Location of async usage*rtl/ptr_xrp.sv:*Location of sync usage*ready_q <= rst_ni*"
// Register port readies and valids in ptr_csr_axi, held clear until the internal reset ends
lint_off -rule SYNCASYNCNET -file "*/ptr_csr.sv" -match "*'rst_ni'*Location of async usage*rtl/ptr_csr_axi.sv:*Location of sync usage*end else if (!rst_ni) begin*"
// Egress tvalid, held low until the internal reset ends
lint_off -rule SYNCASYNCNET -file "*/ptr_dec.sv" -match "*'rst_ni'*Location of async usage*rtl/ptr_dec.sv:*Location of sync usage*end else if (!rst_ni) begin*"
// Notice tvalid, held low until the internal reset ends
lint_off -rule SYNCASYNCNET -file "*/ptr_dec_ntc.sv" -match "*'rst_ni'*Location of async usage*rtl/ptr_dec_ntc.sv:*Location of sync usage*end else if (!rst_ni) begin*"
// Audit wvalid, held low until the internal reset ends
lint_off -rule SYNCASYNCNET -file "*/ptr_aud.sv" -match "*'rst_ni'*Location of async usage*rtl/ptr_aud.sv:*Location of sync usage*end else if (!rst_ni) begin*"

// The uses in flops without an asynchronous reset are reached ahead of those in
// flops that the reset pin clears, so a new use in a plain clocked flop is
// reported in every unit. In a unit with a waived use, a new use in a flop that
// the pin clears is reported only when Verilator reaches it first, which it does
// for the unit's own flops ahead of its submodules' and otherwise in source order.
// A read of a reset in a flop that the same reset clears counts as an
// asynchronous use, and a reset that reaches flops through logic they share, as
// in the clear of the audit address FIFO, is not seen at all. Neither is reported.

// The packages hold constants for every unit and both builds, and a build or
// a unit linted alone uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/ptr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ptr_cfg_pkg.sv"

// A staged update carries its kind and index next to the data words, and the
// record decoders read only the data words.
lint_off -rule UNUSEDSIGNAL -file "*/ptr_pkg.sv" -match "*'update'*"
