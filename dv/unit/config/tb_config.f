// Files of the register block test, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
rtl/periphery/nd_readback_queue.sv
rtl/periphery/nd_config.sv
dv/unit/config/tb_config.sv
