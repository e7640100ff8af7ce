# Layouts of make pnr, in the order they are built. Each has its settings
# (NAME.mk, read by the flow) and constraints (NAME.sdc) here, and starts from
# a synthesized netlist.

LAYOUTS := nd_core nd_periphery
# Layouts built only by their own target (make pnr/NAME)
LAYOUTS_EXTRA := nd_top_16x16

# Netlist of each layout, the target that writes it, and the RTL it is
# proved against (top, parameters and file lists)
LAYOUT_NETLIST_nd_core = $(call synth_netlist,nd_core)
LAYOUT_NETLIST_TARGET_nd_core = $(SYNTH_DIR)/nd_core/synth.done
LAYOUT_TOP_nd_core := nd_core
LAYOUT_LISTS_nd_core = $(call SYNTH_LIST,nd_core)

LAYOUT_NETLIST_nd_periphery = $(call synth_netlist,nd_periphery)
LAYOUT_NETLIST_TARGET_nd_periphery = $(SYNTH_DIR)/nd_periphery/synth.done
LAYOUT_TOP_nd_periphery := nd_periphery
LAYOUT_CORES_nd_periphery := 4
LAYOUT_LISTS_nd_periphery = $(call SYNTH_LIST,nd_periphery)

# The 16 x 16 chip, flat, from the netlist of the netlist tests
LAYOUT_NETLIST_nd_top_16x16 = $(NETLIST_DIR)/nd_top_16x16/net.v
LAYOUT_NETLIST_TARGET_nd_top_16x16 = $(NETLIST_DIR)/nd_top_16x16/net.v
LAYOUT_TOP_nd_top_16x16 := nd_top
LAYOUT_PARAMS_nd_top_16x16 := ROWS=16 COLS=16
LAYOUT_LISTS_nd_top_16x16 := rtl/nd_top.f
LAYOUT_EQUIV_LINES_nd_top_16x16 := control_rule: off
LAYOUT_EQUIV_BUDGET_S_nd_top_16x16 := 2400

# Files of each layout beside its settings and constraints
LAYOUT_SCRIPTS := syn/layout/reset_timing.tcl syn/layout/corner_report.tcl
LAYOUT_FILES_nd_core := syn/layout/nd_core_pins.tcl
LAYOUT_FILES_nd_periphery := syn/layout/nd_periphery_pins.tcl syn/layout/nd_periphery_stages.tcl
LAYOUT_FILES_nd_top_16x16 := syn/layout/nd_top_pins.tcl
