# Periphery layout, a strip under the matrix as wide as the chip

export PLATFORM = asap7
export DESIGN_NAME = nd_periphery
export DESIGN_NICKNAME = nd_periphery

LAYOUT_HOME := $(dir $(DESIGN_CONFIG))
export SDC_FILE = $(LAYOUT_HOME)nd_periphery.sdc

# Payload buffer macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
# The macros keep 15 um at their pin sides, as in the 16 x 16 chip
export MACRO_PLACE_HALO = 15 2

# Corners
# The macro has one library, used at both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The die spans the 50 columns of 400 um. All columns' items converge on the
# event builder at the middle of the top edge, and a die of 100 um height
# left the global router short of horizontal tracks there, so it is 300 um
# high and placed at a lower density.
export DIE_AREA = 0 0 20000 300
export CORE_AREA = 2.16 2.16 19997.84 297.84
export PLACE_DENSITY = 0.50
export PRE_IO_PLACEMENT_TCL = $(LAYOUT_HOME)nd_periphery_pins.tcl

# Placement
# The registers of the links, pipes and trees are fixed at their hops before
# global placement (see the script). With the long paths held by them,
# timing-driven placement only added half an hour to the run.
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(LAYOUT_HOME)nd_periphery_stages.tcl
export GPL_TIMING_DRIVEN = 0

# No fill cells, because the die at about 2 % utilization would take some
# 20 million of them (the core's 0.16 mm2 took 0.5 million)
export FILL_CELLS =

# Timing
# Incremental repair after global routing is skipped, because the router can
# stop (DRT-9419) after it where a path misses the clock by far.
export PRE_CTS_TCL = $(LAYOUT_HOME)reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_HOME)corner_report.tcl
export REPORT_CLOCK_SKEW = 1
export SKIP_LAST_GASP = 1
export SKIP_INCREMENTAL_REPAIR = 1
