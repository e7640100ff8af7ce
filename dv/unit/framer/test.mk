TESTS += framer
framer_TOP := tb_framer
framer_FILES := dv/unit/framer/tb_framer.f
framer_C :=
framer_SEEDS := 1 2 3
framer_ARGS :=
framer_TWOSTATE_DUT := nd_lane_framer
