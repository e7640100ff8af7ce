// Far ends of the column links and the readback merge, paths from the repository root
+incdir+rtl/pkg
rtl/periphery/nd_eoc_buffer.sv
rtl/periphery/nd_column_link.sv
rtl/periphery/nd_readback_arbiter.sv
rtl/periphery/nd_readback_merge.sv
