// Files of the lane framer test, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
-f rtl/periphery_framer.f
dv/unit/framer/tb_framer.sv
