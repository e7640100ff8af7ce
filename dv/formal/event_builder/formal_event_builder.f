// Event builder proof, paths from the repository root
rtl/pkg/nd_pkg.sv
rtl/common/nd_fifo.sv
rtl/periphery/nd_builder_skip.sv
rtl/periphery/nd_builder_release.sv
rtl/periphery/nd_builder_resync.sv
rtl/periphery/nd_event_builder.sv
dv/formal/event_builder/formal_event_builder.sv
