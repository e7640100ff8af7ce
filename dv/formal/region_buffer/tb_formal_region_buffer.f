// nd_region_buffer proof harness in simulation, paths from the repository root
-f rtl/pkg.f
rtl/matrix/nd_region_buffer.sv
dv/formal/region_buffer/formal_region_buffer.sv
dv/formal/region_buffer/tb_formal_region_buffer.sv
