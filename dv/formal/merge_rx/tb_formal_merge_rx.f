// nd_merge_rx proof harness in simulation, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
rtl/periphery/nd_merge_descrambler.sv
rtl/periphery/nd_merge_forward.sv
rtl/periphery/nd_merge_rx.sv
dv/formal/merge_rx/formal_merge_rx.sv
dv/formal/merge_rx/tb_formal_merge_rx.sv
