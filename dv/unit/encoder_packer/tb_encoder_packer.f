// Files of the encoder and packer test, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
-f rtl/periphery_output.f
dv/unit/encoder_packer/tb_encoder_packer.sv
