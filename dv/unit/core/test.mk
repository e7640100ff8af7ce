TESTS += core
core_TOP := tb_core
core_FILES := dv/unit/core/tb_core.f
core_C :=
core_SEEDS := 1 2 3
core_ARGS :=
core_TWOSTATE_DUT := nd_core
core_TIMEOUT := 1200
