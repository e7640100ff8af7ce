[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/nd_pkg.sv rtl/matrix/nd_region_buffer.sv dv/formal/region_buffer/formal_region_buffer.sv --top formal_region_buffer
prep -top formal_region_buffer

[files]
rtl/pkg/nd_assert.svh rtl/pkg/nd_assert.svh
rtl/pkg/nd_pkg.sv rtl/pkg/nd_pkg.sv
rtl/matrix/nd_region_buffer.sv rtl/matrix/nd_region_buffer.sv
dv/formal/region_buffer/formal_region_buffer.sv dv/formal/region_buffer/formal_region_buffer.sv
