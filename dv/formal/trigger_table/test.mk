TESTS += formal_trigger_table
formal_trigger_table_TOP := tb_formal_trigger_table
formal_trigger_table_FILES := dv/formal/trigger_table/tb_formal_trigger_table.f
formal_trigger_table_C :=
formal_trigger_table_SEEDS := 1 2
formal_trigger_table_ARGS :=
