# Commands of the simulator and of synthesis, included by the Makefile

# Simulator. The runner fills in {lists} {top} {seed} {options} {plusargs}.
SIM_RUN := poppy sim --timescale 1ns/1ps {lists} --top {top} --seed {seed} {options} {plusargs}
SIM_CHECK := poppy sim --lint-only --timescale 1ns/1ps {lists} --top {top}

# Top-level testbench, built once per build into {folder} and run from there
# for every test and seed. Every variable without an initial value starts at
# a value drawn from the seed, in ptr_top and in the testbench alike.
SIM_TOP_BUILD := poppy verilate --binary --timing --assert --x-initial unique --x-assign unique \
  --timescale 1ns/1ps {lists} --top-module {top} -Mdir {folder} -o sim
SIM_TOP_RUN := {folder}/sim +verilator+seed+{seed} +verilator+rand+reset+2 {plusargs}

# Synthesis lint with the chip rules. The SRAM models are trusted black
# boxes, so the macros are not built as flops.
MACRO_MODELS := $(shell sed -e 's/\#.*//' rtl/ptr_macros.f)
ELAB_MACROS := $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))
ELAB_RULES := --rules chip --no-latches

# Front-end warnings on which simulation and the netlist can differ fail the
# check: SV-222, a function that reads a signal it does not take as an
# argument, and SV-276, an array read that can pass the end of the array.
ELAB_FATAL_WARNINGS := \[(SV-222|SV-276)\]

# $(call elab_fatal_check,log) fails when the log holds such a warning
elab_fatal_check = ! grep -E '$(ELAB_FATAL_WARNINGS)' $(1)

# $(call elab_command,build,log)
elab_command = gatesyn lint $(ELAB_RULES) --top ptr_top $(ELAB_MACROS) -f rtl/ptr_$(1).f > $(2) 2>&1 \
  && $(call elab_fatal_check,$(2))

# $(call elab_lib_command,top,parameters,log) for one library module
elab_lib_command = gatesyn lint $(ELAB_RULES) --top $(1) \
  $$(for p in $(2); do printf -- ' -G %s' "$$p"; done) $(ELAB_MACROS) -f lint/lib.f > $(3) 2>&1 \
  && $(call elab_fatal_check,$(3))

# Presence and versions of the simulator and of synthesis
check-tools:
	@for tool in poppy gatesyn; do \
	  command -v $$tool > /dev/null 2>&1 || \
	    { echo "ERROR: $$tool is not on PATH, and CI does not install it" >&2; exit 1; }; \
	done
	@poppy --version
	@gatesyn --version

.PHONY: check-tools

# Synthesis and timing at the slow corner
include tools/synth.mk

# Place and route, equivalence and gate-level simulation
include tools/pnr.mk
include tools/eq.mk
include tools/gate.mk
