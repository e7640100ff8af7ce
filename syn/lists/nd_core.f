// Core block: regions, gather engine and chain stage
-f rtl/pkg.f
-f rtl/common.f
-f rtl/matrix_core.f
