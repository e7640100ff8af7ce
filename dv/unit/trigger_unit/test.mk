TESTS += trigger_unit
trigger_unit_TOP := tb_trigger_unit
trigger_unit_FILES := dv/unit/trigger_unit/tb_trigger_unit.f
trigger_unit_C :=
trigger_unit_SEEDS := 1 2 3
trigger_unit_ARGS :=
trigger_unit_TIMEOUT := 900
