[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I rtl/pkg rtl/pkg/nd_pkg.sv rtl/periphery/nd_trigger_table.sv dv/formal/trigger_table/formal_trigger_table.sv --top formal_trigger_table
prep -top formal_trigger_table

[files]
rtl/pkg/nd_assert.svh rtl/pkg/nd_assert.svh
rtl/pkg/nd_pkg.sv rtl/pkg/nd_pkg.sv
rtl/periphery/nd_trigger_table.sv rtl/periphery/nd_trigger_table.sv
dv/formal/trigger_table/formal_trigger_table.sv dv/formal/trigger_table/formal_trigger_table.sv
