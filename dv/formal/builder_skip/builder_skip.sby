[tasks]
steps
cycles

[options]
steps: mode prove
steps: depth 2
cycles: mode bmc
cycles: depth 140

[engines]
steps: smtbmc yices
cycles: abc bmc3

[script]
steps: read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/nd_pkg.sv rtl/periphery/nd_builder_skip.sv dv/formal/builder_skip/formal_builder_skip.sv --top formal_builder_skip
cycles: read_slang -D SYNTHESIS -D OWED_CYCLES -I rtl/pkg rtl/pkg/nd_pkg.sv rtl/periphery/nd_builder_skip.sv dv/formal/builder_skip/formal_builder_skip.sv --top formal_builder_skip
prep -top formal_builder_skip

[files]
rtl/pkg/nd_assert.svh rtl/pkg/nd_assert.svh
rtl/pkg/nd_pkg.sv rtl/pkg/nd_pkg.sv
rtl/periphery/nd_builder_skip.sv rtl/periphery/nd_builder_skip.sv
dv/formal/builder_skip/formal_builder_skip.sv dv/formal/builder_skip/formal_builder_skip.sv
