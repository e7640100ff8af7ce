// Files of the RAM model test, paths from the repository root
-f rtl/macros.f
dv/unit/ram_macros/tb_ram_models.sv
