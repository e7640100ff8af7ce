// nd_event_builder proof harness in simulation, paths from the repository root
-f rtl/pkg.f
rtl/common/nd_fifo.sv
-f rtl/periphery_builder.f
dv/formal/event_builder/formal_event_builder.sv
dv/formal/event_builder/tb_formal_event_builder.sv
