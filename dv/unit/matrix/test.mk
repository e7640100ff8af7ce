TESTS += matrix
matrix_TOP := tb_matrix
matrix_FILES := dv/unit/matrix/tb_matrix.f
matrix_C :=
matrix_SEEDS := 1 2 3
matrix_ARGS :=
matrix_TIMEOUT := 300
