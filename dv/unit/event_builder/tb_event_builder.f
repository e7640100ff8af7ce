// Files of the event builder test, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
-f rtl/periphery_builder.f
dv/unit/event_builder/tb_event_builder.sv
-f dv/formal/bind/bind_builder.f
