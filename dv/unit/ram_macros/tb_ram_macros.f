// Files of the RAM macro test, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
dv/unit/ram_macros/tb_ram_1r1w_check.sv
dv/unit/ram_macros/tb_ram_1rw_check.sv
dv/unit/ram_macros/tb_ram_macros.sv
