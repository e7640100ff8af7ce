TESTS += matrix_sums
matrix_sums_TOP := tb_matrix_sums
matrix_sums_FILES := dv/unit/matrix_sums/tb_matrix_sums.f
matrix_sums_C :=
matrix_sums_SEEDS := 1 2
matrix_sums_ARGS :=
matrix_sums_TIMEOUT := 300
