// Input lane receivers, paths from the repository root
+incdir+rtl/pkg
rtl/periphery/nd_merge_descrambler.sv
rtl/periphery/nd_merge_forward.sv
rtl/periphery/nd_merge_rx.sv
