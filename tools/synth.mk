# Synthesis of ptr_top with gatesyn at the slow corner, included by flow.mk.
# The libraries and cell choices are in syn/asap7.mk, the constraints in
# syn/ptr_top.sdc.

include syn/asap7.mk

SYNTH_SDC ?= syn/ptr_top.sdc
SYNTH_THREADS ?= 8
SYNTH_EFFORT ?= medium

# $(call synth_command,build,folder)
synth_command = SYN_BUILD=$(1) SYN_OUT=$(2) SYN_TOP=ptr_top \
  SYN_LISTS=rtl/ptr_$(1).f SYN_SDC=$(SYNTH_SDC) \
  SYN_CELL_LIBS='$(SYN_CELL_LIBS)' SYN_MACROS='$(SYN_MACROS)' SYN_MACRO_LIBS='$(SYN_MACRO_LIBS)' \
  SYN_LEFS='$(SYN_LEFS)' SYN_WIRE_RC='$(SYN_WIRE_RC)' SYN_DONT_USE='$(SYN_DONT_USE)' \
  SYN_TIE_HIGH='$(SYN_TIE_HIGH)' SYN_TIE_LOW='$(SYN_TIE_LOW)' \
  SYN_THREADS=$(SYNTH_THREADS) SYN_EFFORT=$(SYNTH_EFFORT) sh tools/synth.sh
