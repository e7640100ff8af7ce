TESTS += ram_macros
ram_macros_TOP := tb_ram_macros
ram_macros_FILES := dv/unit/ram_macros/tb_ram_macros.f
ram_macros_C :=
ram_macros_SEEDS := 1 2
ram_macros_ARGS :=

TESTS += ram_models
ram_models_TOP := tb_ram_models
ram_models_FILES := dv/unit/ram_macros/tb_ram_models.f
ram_models_C :=
ram_models_SEEDS := 1 2
ram_models_ARGS :=

# Unknown controls need four-state values, so Verilator skips this one
TESTS += ram_models_unknown
ram_models_unknown_TOP := tb_ram_models
ram_models_unknown_FILES := dv/unit/ram_macros/tb_ram_models.f
ram_models_unknown_C :=
ram_models_unknown_SEEDS := 1
ram_models_unknown_ARGS := +unknown_controls
ram_models_unknown_FOUR_STATE := 1
