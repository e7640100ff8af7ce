// Whole chip, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
-f rtl/matrix.f
-f rtl/periphery.f
rtl/top/nd_periphery.sv
rtl/top/nd_top.sv
