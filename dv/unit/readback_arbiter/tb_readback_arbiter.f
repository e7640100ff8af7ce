// Files of the readback arbiter test, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
rtl/periphery/nd_readback_arbiter.sv
dv/unit/readback_arbiter/tb_readback_arbiter.sv
