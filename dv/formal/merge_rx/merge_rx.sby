[tasks]
depth4
depth8

[options]
depth4: mode prove
depth8: mode prove

[engines]
depth4: abc pdr
depth8: abc pdr

[script]
depth4: read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/nd_pkg.sv rtl/common/nd_sync.sv rtl/common/nd_fifo.sv rtl/periphery/nd_merge_descrambler.sv rtl/periphery/nd_merge_forward.sv rtl/periphery/nd_merge_rx.sv dv/formal/merge_rx/formal_merge_rx.sv --top formal_merge_rx -G FORWARD_DEPTH=4
depth8: read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/nd_pkg.sv rtl/common/nd_sync.sv rtl/common/nd_fifo.sv rtl/periphery/nd_merge_descrambler.sv rtl/periphery/nd_merge_forward.sv rtl/periphery/nd_merge_rx.sv dv/formal/merge_rx/formal_merge_rx.sv --top formal_merge_rx -G FORWARD_DEPTH=8
prep -top formal_merge_rx

[files]
rtl/pkg/nd_assert.svh rtl/pkg/nd_assert.svh
rtl/pkg/nd_pkg.sv rtl/pkg/nd_pkg.sv
rtl/common/nd_sync.sv rtl/common/nd_sync.sv
rtl/common/nd_fifo.sv rtl/common/nd_fifo.sv
rtl/periphery/nd_merge_descrambler.sv rtl/periphery/nd_merge_descrambler.sv
rtl/periphery/nd_merge_forward.sv rtl/periphery/nd_merge_forward.sv
rtl/periphery/nd_merge_rx.sv rtl/periphery/nd_merge_rx.sv
dv/formal/merge_rx/formal_merge_rx.sv dv/formal/merge_rx/formal_merge_rx.sv
