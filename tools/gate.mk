# Gate-level simulation of a netlist of ptr_top in poppy, from unknown
# values, with the kit's cell models and no timing. Included by flow.mk.

GATE_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_TESTS ?= squashed_beat_long_short

# $(call gate_command,build,netlist,folder)
gate_command = GATE_BUILD=$(1) GATE_NETLIST=$(abspath $(2)) GATE_WORK=$(abspath $(3)) \
  GATE_CELLS='$(GATE_CELL_MODELS)' GATE_MACROS='$(MACRO_MODELS)' GATE_TESTS='$(GATE_TESTS)' \
  GATE_SEED=$(SEED) sh tools/gate.sh
