TESTS += formal_merge_rx
formal_merge_rx_TOP := tb_formal_merge_rx
formal_merge_rx_FILES := dv/formal/merge_rx/tb_formal_merge_rx.f
formal_merge_rx_C :=
formal_merge_rx_SEEDS := 1 2
formal_merge_rx_ARGS :=
