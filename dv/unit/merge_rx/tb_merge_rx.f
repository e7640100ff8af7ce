// Files of the merge receiver test, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
rtl/periphery/nd_merge_descrambler.sv
rtl/periphery/nd_merge_forward.sv
rtl/periphery/nd_merge_rx.sv
dv/unit/merge_rx/tb_merge_rx.sv
