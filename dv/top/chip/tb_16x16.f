// Chip testbench at 16x16 pixels
+define+TB_ROWS=16
+define+TB_COLS=16
-f dv/tb/tb_top.f
-f dv/formal/bind/bind.f
