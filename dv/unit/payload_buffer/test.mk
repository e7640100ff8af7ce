TESTS += payload_buffer
payload_buffer_TOP := tb_payload_buffer
payload_buffer_FILES := dv/unit/payload_buffer/tb_payload_buffer.f
payload_buffer_C :=
payload_buffer_SEEDS := 1 2 3
payload_buffer_ARGS :=
payload_buffer_TWOSTATE_DUT := nd_payload_buffer
