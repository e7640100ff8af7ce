-f rtl/pkg.f
dv/unit/regmap/tb_regmap.sv
