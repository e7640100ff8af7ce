// Column block, with the core read as its timing model
-f rtl/pkg.f
-f rtl/common.f
rtl/matrix/nd_column.sv
