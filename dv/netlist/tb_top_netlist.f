// Chip testbench on the 16 x 16 chip netlist, which the run script adds with
// the cell models
+define+TB_NETLIST
+define+TB_ROWS=16
+define+TB_COLS=16
+define+NETLIST_ROWS=16
+define+NETLIST_COLS=16
-f rtl/pkg.f
-f rtl/macros.f
dv/netlist/nd_top.sv
dv/tb/tb_top.sv
