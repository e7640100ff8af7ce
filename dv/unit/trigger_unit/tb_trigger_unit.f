// Files of the trigger unit test, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
-f rtl/periphery_trigger.f
dv/unit/trigger_unit/tb_trigger_unit.sv
