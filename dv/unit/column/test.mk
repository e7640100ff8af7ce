TESTS += column
column_TOP := tb_column
column_FILES := dv/unit/column/tb_column.f
column_C :=
column_SEEDS := 1 2 3
column_ARGS :=
column_TIMEOUT := 900
