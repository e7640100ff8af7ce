// Chip top, with the matrix and the periphery left as boxes
-f rtl/pkg.f
-f rtl/common.f
rtl/top/nd_top.sv
rtl/matrix/nd_matrix.sv
rtl/top/nd_periphery.sv
