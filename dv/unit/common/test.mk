TESTS += common
common_TOP := tb_common
common_FILES := dv/unit/common/tb_common.f
common_C :=
common_SEEDS := 1 2 3
common_ARGS :=
common_TWOSTATE_DUT := nd_fifo
