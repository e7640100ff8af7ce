// Upset test of the configuration block netlist, with the netlist and the cell
// models added by the run script
-f rtl/pkg.f
rtl/periphery/nd_monitor.sv
dv/netlist/tb_tmr_netlist.sv
