[tasks]
cycles

[options]
cycles: mode prove
cycles: depth 2

[engines]
cycles: smtbmc yices

[script]
cycles: read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/nd_pkg.sv rtl/periphery/nd_builder_skip.sv dv/formal/builder_skip/formal_builder_skip.sv --top formal_builder_skip
prep -top formal_builder_skip

[files]
rtl/pkg/nd_assert.svh rtl/pkg/nd_assert.svh
rtl/pkg/nd_pkg.sv rtl/pkg/nd_pkg.sv
rtl/periphery/nd_builder_skip.sv rtl/periphery/nd_builder_skip.sv
dv/formal/builder_skip/formal_builder_skip.sv dv/formal/builder_skip/formal_builder_skip.sv
