// Chip testbench at 16x400 pixels, every core column two cores tall
+define+TB_ROWS=16
+define+TB_COLS=400
-f dv/tb/tb_top.f
-f dv/formal/bind/bind.f
