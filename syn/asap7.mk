# ASAP7 slow-corner libraries and cell choices for synthesis and timing, in the platform's own terms
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
WC_NLDM_LIB_FILES := $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
TECH_LEF := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
SC_LEF := $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
PLACE_SITE := asap7sc7p5t
SET_RC_TCL := $(PLATFORM_DIR)/setRC.tcl

# Functional cell models for gate-level simulation. The libraries above are the SS corner and these the TT one, but
# the cell names and functions are the same. empty.v gives the physical-only cells.
CELL_MODEL_DIR := $(PLATFORM_DIR)/verilog/stdcell
CELL_MODELS := $(sort $(wildcard $(CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(CELL_MODEL_DIR)/empty.v

# RAM macros that the wrappers tile from; their libraries go last
MACRO_NAMES := fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_64x256 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
ADDITIONAL_LIBS := $(foreach macro,$(MACRO_NAMES),$(ASAP7_LIB_DIR)/$(macro).lib)
ADDITIONAL_LEFS := $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)

DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SDC_FILE := syn/hsw_ftl.sdc
