# Synthesis of ptr_top with gatesyn at the slow corner, included by flow.mk.
# The libraries and cell choices are in syn/asap7.mk, the constraints in
# syn/ptr_top.sdc.

include syn/asap7.mk

# TOP names one unit of the build to synthesize alone, with the generic unit
# constraints and its results in build/<build>/synth_<unit>
TOP ?= ptr_top
ifeq ($(TOP),ptr_top)
  SYNTH_SDC ?= syn/ptr_top.sdc
  synth_folder = $(1)
else
  SYNTH_SDC ?= syn/ptr_unit.sdc
  synth_folder = $(1)_$(TOP)
endif
SYNTH_THREADS ?= 8

# Free memory that a whole-build run needs before it starts, in GiB, by the
# build synthesized, which for make pnr BUILD=large is large_layout. The
# large build peaked at 23.3 GB (21.7 GiB). Its layout size has not been
# synthesized yet, so it is held to the same figure. A single unit needs no
# check, and SYNTH_MEMORY_GIB overrides the figure.
ifeq ($(TOP),ptr_top)
  synth_memory = $(or $(SYNTH_MEMORY_GIB),$(if $(filter large large_layout,$(1)),21,4))
else
  synth_memory = $(or $(SYNTH_MEMORY_GIB),0)
endif
SYNTH_EFFORT ?= medium

# Share of the clock period that synthesis builds for. gatesyn makes each
# path as small as the clock lets it, so at the full period any path that a
# smaller form fits ends with almost no slack by its estimate, and layouts
# part from that estimate by up to 3 % of the period.
# An aim of 0.97 keeps those 3 % on every path. It holds for every build,
# for a unit synthesized alone and for the units of the equivalence check,
# and a build is still judged against the full period.
SYNTH_AIM := 0.97

# Scripts and settings behind a netlist, so that make pnr synthesizes again
# after a change to them
SYNTH_SCRIPTS := tools/synth.sh tools/synth.tcl tools/synth.mk syn/asap7.mk

# $(call synth_command,build,folder)
synth_command = SYN_BUILD=$(1) SYN_OUT=$(call synth_folder,$(2)) SYN_TOP=$(TOP) \
  SYN_LISTS=rtl/ptr_$(1).f SYN_SDC=$(SYNTH_SDC) \
  SYN_CELL_LIBS='$(SYN_CELL_LIBS)' SYN_MACROS='$(SYN_MACROS)' SYN_MACRO_LIBS='$(SYN_MACRO_LIBS)' \
  SYN_LEFS='$(SYN_LEFS)' SYN_WIRE_RC='$(SYN_WIRE_RC)' SYN_DONT_USE='$(SYN_DONT_USE)' \
  SYN_TIE_HIGH='$(SYN_TIE_HIGH)' SYN_TIE_LOW='$(SYN_TIE_LOW)' \
  SYN_THREADS=$(SYNTH_THREADS) SYN_EFFORT=$(SYNTH_EFFORT) SYN_AIM=$(SYNTH_AIM) SYN_MEMORY_GIB=$(call synth_memory,$(1)) \
  sh tools/synth.sh
