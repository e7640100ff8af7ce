# The core as a block of the 16 x 16 chip with blocks, laid out from its own settings and
# constraints. The flow builds a block from the settings in a folder named
# after it beside the chip's settings.

include $(dir $(lastword $(MAKEFILE_LIST)))../nd_core.mk

# The chip's flow looks for the block's results under this name
export DESIGN_NICKNAME = nd_top_16x16_blocks_nd_core

# The chip's netlist is on the command line of the flow, so the core's own
# netlist (CORE_NETLIST, also given there) must override it
override export SYNTH_NETLIST_FILES = $(CORE_NETLIST)
