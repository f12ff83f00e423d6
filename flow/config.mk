# Layout of one Kennet-FMI unit on ASAP7 from its synthesized netlist
#
# make pnr sets PNR_UNIT and PNR_FOLDER (the unit's build folder, which holds
# synth/netlist.v) and WORK_HOME, and calls the flow's Makefile with this file.

FLOW_FOLDER := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
include $(FLOW_FOLDER)units.mk

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_FOLDER)/synth/netlist.v
export SDC_FILE = $(FLOW_FOLDER)kn_layout.sdc
export KN_SYNTH_SDC = $(abspath $(FLOW_FOLDER)../syn/kn.sdc)
export KN_FLOW_FOLDER = $(abspath $(FLOW_FOLDER))
export POST_CTS_TCL = $(FLOW_FOLDER)cts_paths.tcl

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind the wrappers, one Liberty view for both corners
MACROS := fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x256 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 5 5

# Floorplan and placement
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION_$(PNR_UNIT)),$(PNR_UTILIZATION_DEFAULT))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# Pins on two layers each way, because several units have thousands of port bits
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Hold is repaired with a small margin at the fast corner
export HOLD_SLACK_MARGIN = 20
export TNS_END_PERCENT = 100

# Per-corner timing, wiring and DRC summary
export POST_FINAL_REPORT_TCL = $(FLOW_FOLDER)report_corners.tcl
