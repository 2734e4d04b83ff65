# Flow settings for one unit at a time; the Makefile sets PNR_TOP, PNR_NETLIST, PNR_SDC and PNR_REPORT_TCL
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Both corners are timed and repaired
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the wrappers
PNR_MACROS := fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_64x256 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export POST_PDN_TCL = $(dir $(DESIGN_CONFIG))macro_pins.tcl

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export GPL_TIMING_DRIVEN = 1
export GPL_ROUTABILITY_DRIVEN = 1
export TNS_END_PERCENT = 100

# Unit summary at the end of the final report
export POST_FINAL_REPORT_TCL = $(PNR_REPORT_TCL)


# Units with more pins than a die at 40% has room for get a larger die
ifeq ($(PNR_TOP),hsw_axi_mux)
export CORE_UTILIZATION = 4
endif
ifeq ($(PNR_TOP),hsw_format)
export CORE_UTILIZATION = 15
endif
ifeq ($(PNR_TOP),hsw_format_ctrl)
export CORE_UTILIZATION = 1.5
endif
ifeq ($(PNR_TOP),hsw_sysop_arb)
export CORE_UTILIZATION = 5
endif
ifeq ($(PNR_TOP),hsw_sys_arb)
export CORE_UTILIZATION = 12
endif

# Hold is repaired on global-route parasitics, and the routed wires left a macro write pin 0.3 ps short at BC,
# so the repair keeps 5 ps in hand (10 ps packed the rows and cost 39 ps of setup)
ifeq ($(PNR_TOP),hsw_map_update)
export HOLD_SLACK_MARGIN = 5
endif

# The unbounded clock tree of these units reached some 550 ps at the registers, and every input and the reset needed
# about as much hold padding, which then sat on setup paths. A skew bound keeps the tree near 380 ps.
ifneq ($(filter $(PNR_TOP),hsw_write_alloc hsw_rebuild),)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 60
endif

# At the default density the rebuild's clock tree found no room beside some registers among its RAM macros (a slew of
# 270 ps at a register, 400 to 490 ps of latency), and hold repair ran out of buffers. A lower density leaves room.
ifeq ($(PNR_TOP),hsw_rebuild)
export PLACE_DENSITY = 0.45
endif

# Units that are mostly RAM macros: the clock port sits at the middle of an edge and the tree's skew is bounded.
# Every path from an input port into a register is padded with hold buffers as long as the tree's latency, and
# these buffers then sit on the long paths from the same ports.
ifneq ($(filter $(PNR_TOP),hsw_sb_manager hsw_victim_select),)
export IO_CONSTRAINTS = $(dir $(DESIGN_CONFIG))clock_pin.tcl
export CTS_ARGS = -max_skew 60
endif
