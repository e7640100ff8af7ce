[tasks]
order
timeout
wait
wait_exact

[options]
order: mode prove
order: depth 2
timeout: mode prove
timeout: depth 2
wait: mode prove
wait: depth 2
wait_exact: mode prove
wait_exact: depth 2

[engines]
smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D ORDER_INDUCTION -I rtl/pkg -f formal_event_builder.f --top formal_event_builder
timeout: read_slang -D SYNTHESIS -D LIVENESS -D ORDER_INDUCTION -G TIMEOUT_WIDTH=16 -I rtl/pkg -f formal_event_builder.f --top formal_event_builder
wait: read_slang -D SYNTHESIS -D COLUMN_WAIT -G TIMEOUT_WIDTH=16 -I rtl/pkg -f formal_event_builder.f --top formal_event_builder
wait_exact: read_slang -D SYNTHESIS -D COLUMN_WAIT -D WAIT_EXACT -G TIMEOUT_WIDTH=16 -I rtl/pkg -f formal_event_builder.f --top formal_event_builder
prep -top formal_event_builder

[files]
formal_event_builder.f dv/formal/event_builder/formal_event_builder.f
rtl/pkg/nd_assert.svh rtl/pkg/nd_assert.svh
rtl/pkg/nd_pkg.sv rtl/pkg/nd_pkg.sv
rtl/common/nd_fifo.sv rtl/common/nd_fifo.sv
rtl/periphery/nd_builder_skip.sv rtl/periphery/nd_builder_skip.sv
rtl/periphery/nd_builder_release.sv rtl/periphery/nd_builder_release.sv
rtl/periphery/nd_builder_resync.sv rtl/periphery/nd_builder_resync.sv
rtl/periphery/nd_event_builder.sv rtl/periphery/nd_event_builder.sv
dv/formal/event_builder/formal_event_builder.sv dv/formal/event_builder/formal_event_builder.sv
