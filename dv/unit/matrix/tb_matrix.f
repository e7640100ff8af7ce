// Matrix test files, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
-f rtl/matrix.f
-f rtl/periphery_links.f
+incdir+dv/unit/column
dv/unit/matrix/tb_matrix.sv
