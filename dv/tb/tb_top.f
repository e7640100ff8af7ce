// Chip testbench sources, after a size list has set TB_ROWS and TB_COLS
-f rtl/nd_top.f
dv/tb/tb_top.sv
dv/tb/tb_cover.sv
