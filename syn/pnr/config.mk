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
# The macros take 73% of the synthesized area. The die is square, with the macros placed by hand
# (macro_place.tcl) and the standard cells spread over what they leave.
export DIE_AREA = 0 0 500 500
export CORE_AREA = 2 2 498 498
export PLACE_DENSITY = 0.50
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/macro_place.tcl
export MACRO_PLACE_HALO = 2 2
export MACRO_ROWS_HALO_X = 4

# TIMING REPAIR
# A small margin on both checks covers the step from routing estimates to extracted wires.
export SETUP_SLACK_MARGIN = 10
export HOLD_SLACK_MARGIN = 10

# HOOKS
export PRE_CTS_TCL = $(LAYOUT_DIR)/reset_timed.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl
