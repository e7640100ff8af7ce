TESTS += encoder_packer
encoder_packer_TOP := tb_encoder_packer
encoder_packer_FILES := dv/unit/encoder_packer/tb_encoder_packer.f
encoder_packer_C :=
encoder_packer_SEEDS := 1 2 3 4
encoder_packer_ARGS :=
encoder_packer_TWOSTATE_DUT := nd_hitmap_encoder
encoder_packer_TIMEOUT := 900
