// Files of the cell test, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
dv/unit/cells/tb_cells.sv
