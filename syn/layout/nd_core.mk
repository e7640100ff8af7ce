# Core layout, one 400 um square of the matrix

export PLATFORM = asap7
export DESIGN_NAME = nd_core
export DESIGN_NICKNAME = nd_core

# The chip layout reads these settings for its core block, so paths count
# from this file rather than from the flow's DESIGN_CONFIG
LAYOUT_HOME := $(dir $(lastword $(MAKEFILE_LIST)))
export SDC_FILE = $(LAYOUT_HOME)nd_core.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Supply and routing layers of a block
# The chip layout places the core as a block from this layout, so the core
# has the platform's block supply grid, whose M5 straps are its supply pins,
# and routes up to M5, leaving M6 and M7 to the chip's straps and wires, as
# in the platform's own block designs.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5

# Floorplan
# The die is the core's own footprint in the matrix, of which the logic
# fills about 4 %.
export DIE_AREA = 0 0 400 400
export CORE_AREA = 2.16 2.16 397.84 397.84
export PLACE_DENSITY = 0.60
export PRE_IO_PLACEMENT_TCL = $(LAYOUT_HOME)nd_core_pins.tcl

# Timing
# Hold is repaired to a margin of 50 ps, because the routed wires of the
# broadcast word's input took 7 ps more hold slack at BC than placement's
# estimate had shown when hold was repaired to zero.
export PRE_CTS_TCL = $(LAYOUT_HOME)reset_timing.tcl
export HOLD_SLACK_MARGIN = 50
export REPORT_CLOCK_SKEW = 1
export SKIP_LAST_GASP = 1
export POST_FINAL_REPORT_TCL = $(LAYOUT_HOME)corner_report.tcl
