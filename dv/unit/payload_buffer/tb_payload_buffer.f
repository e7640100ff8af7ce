// Files of the payload buffer test, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
-f rtl/periphery_output.f
dv/unit/payload_buffer/tb_payload_buffer.sv
