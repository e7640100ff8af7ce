// Module testbench, four chips of 16x16 pixels
+define+TB_ROWS=16
+define+TB_COLS=16
-f rtl/nd_top.f
-f dv/formal/bind/bind.f
dv/module/tb_module_serializer.sv
dv/module/tb_module_link.sv
dv/module/tb_module.sv
