// Chip testbench at 384x400 pixels
+define+TB_ROWS=384
+define+TB_COLS=400
-f dv/tb/tb_top.f
