TESTS += event_builder
event_builder_TOP := tb_event_builder
event_builder_FILES := dv/unit/event_builder/tb_event_builder.f
event_builder_C :=
event_builder_SEEDS := 1 2 3 4
event_builder_ARGS :=
event_builder_TIMEOUT := 900
