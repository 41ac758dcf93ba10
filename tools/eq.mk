# Equivalence with the RTL by eqcheck, against a reference that gatesyn
# writes, with the stages of synthesis as hints. Included by flow.mk.

EQ_WALL ?= 3600
EQ_THREADS ?= 4
EQ_RSS ?= 14
EQ_JOBS ?= 1
EQ_UNIT_LIST ?= syn/equiv_units.list
EQ_RESET ?=
EQ_RESET_CYCLES ?= 4

eq_settings = EQ_BUILD=$(1) EQ_LISTS=rtl/ptr_$(1).f EQ_MACROS='$(SYN_MACROS)' \
  EQ_LIBS='$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)' EQ_THREADS=$(EQ_THREADS) EQ_RSS=$(EQ_RSS)

# $(call eq_command,build,netlist,stages,folder) proves one netlist of ptr_top
eq_command = $(call eq_settings,$(1)) EQ_NETLIST=$(abspath $(2)) EQ_STAGES=$(abspath $(3)) \
  EQ_WORK=$(abspath $(4)) EQ_WALL=$(EQ_WALL) EQ_RESET='$(EQ_RESET)' EQ_RESET_CYCLES=$(EQ_RESET_CYCLES) sh tools/eq.sh

# $(call eq_units_command,build,folder) synthesizes and proves each row of
# the unit list on its own. EQ_ONLY names some rows.
eq_units_command = $(call eq_settings,$(1)) EQ_WORK=$(abspath $(2)) EQ_UNIT_LIST=$(EQ_UNIT_LIST) \
  EQ_TOP_SDC=syn/ptr_top.sdc EQ_UNIT_SDC=syn/ptr_unit.sdc EQ_ONLY='$(EQ_ONLY)' \
  SYN_BUILD=$(1) SYN_LISTS=rtl/ptr_$(1).f \
  SYN_CELL_LIBS='$(SYN_CELL_LIBS)' SYN_MACROS='$(SYN_MACROS)' SYN_MACRO_LIBS='$(SYN_MACRO_LIBS)' \
  SYN_LEFS='$(SYN_LEFS)' SYN_WIRE_RC='$(SYN_WIRE_RC)' SYN_DONT_USE='$(SYN_DONT_USE)' \
  SYN_TIE_HIGH='$(SYN_TIE_HIGH)' SYN_TIE_LOW='$(SYN_TIE_LOW)' \
  SYN_THREADS=$(EQ_THREADS) SYN_EFFORT=$(SYNTH_EFFORT) SYN_AIM=$(SYNTH_AIM) EQ_JOBS=$(EQ_JOBS) sh tools/eq_units.sh

# $(call eq_layout_command,build,netlist layout read,routed netlist,folder)
# proves the routed netlist equal to the one layout read
eq_layout_command = $(call eq_settings,$(1)) EQ_GOLDEN=$(abspath $(2)) EQ_NETLIST=$(abspath $(3)) \
  EQ_WORK=$(abspath $(4)) EQ_WALL=$(EQ_WALL) sh tools/eq_layout.sh
