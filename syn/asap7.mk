# ASAP7 views and cell choices for synthesis of ptr_top, slow corner, RVT

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

# Standard cells, slow corner. The first library sets the time unit (ps).
SYN_CELL_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# SRAM macros, one library for each model in rtl/ptr_macros.f, so a macro
# added there is picked up here
SYN_MACROS := $(basename $(notdir $(shell sed -e 's/\#.*//' rtl/ptr_macros.f)))
SYN_MACRO_LIBS := $(foreach macro,$(SYN_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

# Physical views, for the wire estimate
SYN_LEFS := \
  $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(foreach macro,$(SYN_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)
SYN_WIRE_RC := $(ASAP7_DIR)/setRC.tcl

# Fractional-drive cells are barred to ease routing, as in the platform's own
# flow. Scan flops and clock-gate cells are not used.
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_TIE_HIGH := TIEHIx1_ASAP7_75t_R H
SYN_TIE_LOW := TIELOx1_ASAP7_75t_R L
