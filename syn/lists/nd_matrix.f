// Matrix block, with the column read as a box
-f rtl/pkg.f
-f rtl/common.f
rtl/matrix/nd_matrix.sv
rtl/matrix/nd_column.sv
