// nd_event_builder proof harness with empty columns in simulation, paths from the repository root
+define+LIVENESS
-f dv/formal/event_builder/tb_formal_event_builder.f
