# The netlist comes from synthesis, and make pnr passes it as SYNTH_NETLIST_FILES.
LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = mz_dec_engine
export DESIGN_NICKNAME = mz_dec_engine_96
export SDC_FILE = $(LAYOUT_DIR)/mz_dec_engine.sdc

# RAM MACROS
RAM_MACROS = fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macros are characterized at a typical corner only, which stands in for both corners.
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The macros take 73% of the synthesized area, so the core is sized from the whole and the
# standard cells spread over what the macros leave and the halos keep free.
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Every register file has about 210 pins on M4 along one side edge. The wide side halo gives each
# pin edge a channel of its own. It cut the router's spacing violations at the pins of the APP
# files after five passes from about 4,300 (halo of 5 um) to about 3,150, which is still not clean.
export MACRO_PLACE_HALO = 12 3

# TIMING REPAIR
# A small margin on both checks covers the step from routing estimates to extracted wires.
export SETUP_SLACK_MARGIN = 10
export HOLD_SLACK_MARGIN = 10

# HOOKS
export PRE_CTS_TCL = $(LAYOUT_DIR)/reset_timed.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl
