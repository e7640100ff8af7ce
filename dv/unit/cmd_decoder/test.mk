TESTS += cmd_decoder
cmd_decoder_TOP := tb_cmd_decoder
cmd_decoder_FILES := dv/unit/cmd_decoder/tb_cmd_decoder.f
cmd_decoder_C :=
cmd_decoder_SEEDS := 1 2 3
cmd_decoder_ARGS :=
cmd_decoder_TIMEOUT := 300
