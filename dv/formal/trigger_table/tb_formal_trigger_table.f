// nd_trigger_table proof harness in simulation, paths from the repository root
-f rtl/pkg.f
rtl/periphery/nd_trigger_table.sv
dv/formal/trigger_table/formal_trigger_table.sv
dv/formal/trigger_table/tb_formal_trigger_table.sv
