// Matrix: regions and cores, then columns and the matrix
-f rtl/matrix_core.f
rtl/matrix/nd_column.sv
rtl/matrix/nd_matrix.sv
