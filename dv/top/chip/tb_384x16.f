// Chip testbench at 384x16 pixels, two full-height columns
+define+TB_ROWS=384
+define+TB_COLS=16
-f dv/tb/tb_top.f
