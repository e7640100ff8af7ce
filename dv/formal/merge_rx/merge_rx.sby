[tasks]
depth4
depth8
depth16

[options]
mode prove
depth 2

[engines]
depth4: smtbmc yices
depth8: smtbmc yices
depth16: smtbmc bitwuzla

[script]
depth4: read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/nd_pkg.sv rtl/common/nd_sync.sv rtl/common/nd_fifo.sv rtl/periphery/nd_merge_descrambler.sv rtl/periphery/nd_merge_forward.sv rtl/periphery/nd_merge_rx.sv dv/formal/merge_rx/formal_merge_rx.sv --top formal_merge_rx -G FORWARD_DEPTH=4
depth8: read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/nd_pkg.sv rtl/common/nd_sync.sv rtl/common/nd_fifo.sv rtl/periphery/nd_merge_descrambler.sv rtl/periphery/nd_merge_forward.sv rtl/periphery/nd_merge_rx.sv dv/formal/merge_rx/formal_merge_rx.sv --top formal_merge_rx -G FORWARD_DEPTH=8
depth16: read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/nd_pkg.sv rtl/common/nd_sync.sv rtl/common/nd_fifo.sv rtl/periphery/nd_merge_descrambler.sv rtl/periphery/nd_merge_forward.sv rtl/periphery/nd_merge_rx.sv dv/formal/merge_rx/formal_merge_rx.sv --top formal_merge_rx -G FORWARD_DEPTH=16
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
