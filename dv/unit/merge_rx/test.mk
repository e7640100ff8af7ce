TESTS += merge_rx
merge_rx_TOP := tb_merge_rx
merge_rx_FILES := dv/unit/merge_rx/tb_merge_rx.f
merge_rx_C :=
merge_rx_SEEDS := 1 2 3
merge_rx_ARGS :=
merge_rx_TWOSTATE_DUT := nd_merge_rx
