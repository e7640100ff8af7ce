# Layouts of make pnr, in the order they are built. Each has its settings
# (NAME.mk, read by the flow) and constraints (NAME.sdc) here, and starts from
# a synthesized netlist.

LAYOUTS := nd_core nd_periphery

# Netlist of each layout and the target that writes it
LAYOUT_NETLIST_nd_core := $(call synth_netlist,nd_core)
LAYOUT_NETLIST_TARGET_nd_core := $(SYNTH_DIR)/nd_core/synth.done
LAYOUT_NETLIST_nd_periphery := $(call synth_netlist,nd_periphery)
LAYOUT_NETLIST_TARGET_nd_periphery := $(SYNTH_DIR)/nd_periphery/synth.done

# Files of each layout beside its settings and constraints
LAYOUT_SCRIPTS := syn/layout/reset_timing.tcl syn/layout/corner_report.tcl
LAYOUT_FILES_nd_core := syn/layout/nd_core_pins.tcl
LAYOUT_FILES_nd_periphery := syn/layout/nd_periphery_pins.tcl
