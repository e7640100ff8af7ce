TESTS += readback_arbiter
readback_arbiter_TOP := tb_readback_arbiter
readback_arbiter_FILES := dv/unit/readback_arbiter/tb_readback_arbiter.f
readback_arbiter_C :=
readback_arbiter_SEEDS := 1 2 3
readback_arbiter_ARGS :=
