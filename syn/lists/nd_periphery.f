// Periphery, read whole
-f rtl/pkg.f
-f rtl/common.f
-f rtl/periphery.f
rtl/top/nd_periphery.sv
