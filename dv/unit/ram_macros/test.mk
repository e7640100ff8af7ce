TESTS += ram_macros
ram_macros_TOP := tb_ram_macros
ram_macros_FILES := dv/unit/ram_macros/tb_ram_macros.f
ram_macros_C :=
ram_macros_SEEDS := 1 2
ram_macros_ARGS :=
