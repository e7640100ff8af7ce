TESTS += formal_region_buffer
formal_region_buffer_TOP := tb_formal_region_buffer
formal_region_buffer_FILES := dv/formal/region_buffer/tb_formal_region_buffer.f
formal_region_buffer_C :=
formal_region_buffer_SEEDS := 1 2
formal_region_buffer_ARGS :=
