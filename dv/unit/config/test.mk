TESTS += config
config_TOP := tb_config
config_FILES := dv/unit/config/tb_config.f
config_C :=
config_SEEDS := 1 2 3
config_ARGS :=
