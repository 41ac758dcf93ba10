# Equivalence of a netlist with the RTL, by eqcheck against a reference that
# gatesyn writes, with the stages of synthesis as hints. Included by flow.mk.

EQ_WALL ?= 3600
EQ_THREADS ?= 4
EQ_RSS ?= 14

# $(call eq_command,build,netlist,stages,folder)
eq_command = EQ_BUILD=$(1) EQ_NETLIST=$(abspath $(2)) EQ_STAGES=$(abspath $(3)) \
  EQ_WORK=$(abspath $(4)) EQ_LISTS=rtl/ptr_$(1).f EQ_MACROS='$(SYN_MACROS)' \
  EQ_LIBS='$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)' EQ_WALL=$(EQ_WALL) EQ_THREADS=$(EQ_THREADS) EQ_RSS=$(EQ_RSS) \
  sh tools/eq.sh
