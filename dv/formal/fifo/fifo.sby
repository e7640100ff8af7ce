[tasks]
depth2
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -D SYNTHESIS -I rtl/pkg rtl/common/nd_fifo.sv dv/formal/fifo/formal_fifo.sv --top formal_fifo -G DEPTH=2
depth3: read_slang -D SYNTHESIS -I rtl/pkg rtl/common/nd_fifo.sv dv/formal/fifo/formal_fifo.sv --top formal_fifo -G DEPTH=3
depth4: read_slang -D SYNTHESIS -I rtl/pkg rtl/common/nd_fifo.sv dv/formal/fifo/formal_fifo.sv --top formal_fifo -G DEPTH=4
prep -top formal_fifo

[files]
rtl/pkg/nd_assert.svh rtl/pkg/nd_assert.svh
rtl/common/nd_fifo.sv rtl/common/nd_fifo.sv
dv/formal/fifo/formal_fifo.sv dv/formal/fifo/formal_fifo.sv
