// Event builder, paths from the repository root
+incdir+rtl/pkg
rtl/periphery/nd_builder_skip.sv
rtl/periphery/nd_builder_release.sv
rtl/periphery/nd_builder_resync.sv
rtl/periphery/nd_event_builder.sv
