// Files of the core unit test, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
-f rtl/matrix_core.f
dv/unit/core/tb_core.sv
-f dv/formal/bind/bind_core.f
