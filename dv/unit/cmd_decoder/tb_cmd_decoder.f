// Files of the command decoder test, paths from the repository root
-f rtl/pkg.f
-f rtl/common.f
-f rtl/periphery_trigger.f
dv/unit/cmd_decoder/tb_cmd_decoder.sv
