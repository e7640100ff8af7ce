TESTS += formal_fifo
formal_fifo_TOP := tb_formal_fifo
formal_fifo_FILES := dv/formal/fifo/tb_formal_fifo.f
formal_fifo_C :=
formal_fifo_SEEDS := 1 2
formal_fifo_ARGS :=
