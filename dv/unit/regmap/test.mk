TESTS += regmap
regmap_TOP := tb_regmap
regmap_FILES := dv/unit/regmap/tb.f
regmap_C := dv/unit/regmap/regmap_check.c
regmap_SEEDS := 1
