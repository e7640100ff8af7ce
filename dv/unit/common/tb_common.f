// Files of the common cell test, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
dv/unit/common/tb_common.sv
