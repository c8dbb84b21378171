# The netlist comes from synthesis, so the flow starts at its floorplan. PCR_NETLIST and
# DESIGN_NICKNAME are given by the make call, one run for each build.
export PLATFORM = asap7
export DESIGN_NAME = pcr_top
export DESIGN_NICKNAME ?= pcr_top
export SYNTH_NETLIST_FILES = $(PCR_NETLIST)

PCR_PNR_DIR := $(dir $(DESIGN_CONFIG))
export SDC_FILE = $(PCR_PNR_DIR)pcr_top.sdc

# both corners at the clock of the SDC, each timed for setup and hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind pcr_mem, by name (fakeram7_256x32, fakeregfile_64x64), none at 4 lanes
PCR_MACROS ?=
export ADDITIONAL_LEFS = $(foreach macro,$(PCR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PCR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# hooks
export PRE_CTS_TCL = $(PCR_PNR_DIR)reset_timing.tcl
export POST_DETAIL_ROUTE_TCL = $(PCR_PNR_DIR)route_figures.tcl
export POST_FINAL_REPORT_TCL = $(PCR_PNR_DIR)final_figures.tcl
