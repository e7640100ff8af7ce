// Region buffer and core, paths from the repository root
+incdir+rtl/pkg
rtl/matrix/nd_region_buffer.sv
rtl/matrix/nd_core_chain.sv
rtl/matrix/nd_core_ctrl.sv
rtl/matrix/nd_core.sv
