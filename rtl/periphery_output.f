// Hit-map encoder, stream packer and payload buffer, paths from the repository root
rtl/periphery/nd_encoder_tree.sv
rtl/periphery/nd_encoder_fine.sv
rtl/periphery/nd_encoder_output.sv
rtl/periphery/nd_hitmap_encoder.sv
rtl/periphery/nd_stream_packer.sv
rtl/periphery/nd_payload_buffer.sv
