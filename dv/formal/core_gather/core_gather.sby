[tasks]
prove
tags

[options]
mode prove
tags: depth 2

[engines]
prove: abc pdr
tags: smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -G REGIONS=2 -I rtl/pkg -f formal_core_gather.f --top formal_core_gather
tags: read_slang -D SYNTHESIS -D GATHER_TAGS -G REGIONS=1 -I rtl/pkg -f formal_core_gather.f --top formal_core_gather
prep -top formal_core_gather

[files]
formal_core_gather.f dv/formal/core_gather/formal_core_gather.f
rtl/pkg/nd_assert.svh rtl/pkg/nd_assert.svh
rtl/pkg/nd_pkg.sv rtl/pkg/nd_pkg.sv
rtl/common/nd_fifo.sv rtl/common/nd_fifo.sv
rtl/matrix/nd_region_buffer.sv rtl/matrix/nd_region_buffer.sv
rtl/matrix/nd_core_chain.sv rtl/matrix/nd_core_chain.sv
rtl/matrix/nd_core_ctrl.sv rtl/matrix/nd_core_ctrl.sv
dv/formal/core_gather/formal_core_gather.sv dv/formal/core_gather/formal_core_gather.sv
