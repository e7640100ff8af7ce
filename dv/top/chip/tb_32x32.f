// Chip testbench at 32x32 pixels
+define+TB_ROWS=32
+define+TB_COLS=32
-f dv/tb/tb_top.f
-f dv/formal/bind/bind.f
