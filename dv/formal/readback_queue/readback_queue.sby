[tasks]
depth16

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/nd_pkg.sv rtl/common/nd_fifo.sv rtl/periphery/nd_readback_queue.sv dv/formal/readback_queue/formal_readback_queue.sv --top formal_readback_queue -G DEPTH=16
prep -top formal_readback_queue

[files]
rtl/pkg/nd_assert.svh rtl/pkg/nd_assert.svh
rtl/pkg/nd_pkg.sv rtl/pkg/nd_pkg.sv
rtl/common/nd_fifo.sv rtl/common/nd_fifo.sv
rtl/periphery/nd_readback_queue.sv rtl/periphery/nd_readback_queue.sv
dv/formal/readback_queue/formal_readback_queue.sv dv/formal/readback_queue/formal_readback_queue.sv
