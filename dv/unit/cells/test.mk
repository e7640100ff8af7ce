TESTS += cells
cells_TOP := tb_cells
cells_FILES := dv/unit/cells/tb_cells.f
cells_C :=
cells_SEEDS := 1 2
cells_ARGS :=
