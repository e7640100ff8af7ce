// Command decoder, trigger unit and calibration, paths from the repository root
+incdir+rtl/pkg
rtl/periphery/nd_cmd_decoder.sv
rtl/periphery/nd_trigger_table.sv
rtl/periphery/nd_trigger_broadcast.sv
rtl/periphery/nd_trigger_unit.sv
rtl/periphery/nd_calibration.sv
