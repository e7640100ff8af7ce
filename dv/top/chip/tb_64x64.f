// Chip testbench at 64x64 pixels
+define+TB_ROWS=64
+define+TB_COLS=64
-f dv/tb/tb_top.f
-f dv/formal/bind/bind.f
