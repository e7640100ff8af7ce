// Matrix sums test files, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
-f rtl/matrix.f
-f rtl/periphery_links.f
dv/unit/matrix_sums/tb_matrix_sums.sv
