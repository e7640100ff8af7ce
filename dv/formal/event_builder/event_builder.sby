[tasks]
order
timeout

[options]
mode bmc
order: depth 14
timeout: depth 20

[engines]
smtbmc yices

[script]
order: read_slang -D SYNTHESIS -I rtl/pkg -f formal_event_builder.f --top formal_event_builder
timeout: read_slang -D SYNTHESIS -D LIVENESS -I rtl/pkg -f formal_event_builder.f --top formal_event_builder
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
