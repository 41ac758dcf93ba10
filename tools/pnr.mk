# Place and route with laypnr running the OpenROAD flow's own scripts
# ($FLOW_HOME), included by flow.mk. The layout's settings are in
# syn/layout/config.mk and the constraints in syn/ptr_top.sdc.

PNR_CORES ?= 4
PNR_CONFIG ?= syn/layout/config.mk

# $(call pnr_command,build,netlist,folder)
pnr_command = PNR_BUILD=$(1) PNR_NETLIST=$(abspath $(2)) PNR_WORK=$(abspath $(3)) \
  PNR_CONFIG=$(abspath $(PNR_CONFIG)) PNR_ROOT=$(CURDIR) PNR_CORES=$(PNR_CORES) \
  PNR_CHECK='$(PYTHON) syn/layout/check_layout.py' sh tools/pnr.sh
