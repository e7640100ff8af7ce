// Periphery units, paths from the repository root
-f rtl/periphery_trigger.f
-f rtl/periphery_links.f
-f rtl/periphery_builder.f
-f rtl/periphery_output.f
-f rtl/periphery_framer.f
-f rtl/periphery_merge.f
rtl/periphery/nd_readback_queue.sv
rtl/periphery/nd_config.sv
rtl/periphery/nd_monitor.sv
