// nd_fifo proof harness in simulation, paths from the repository root
-f rtl/pkg.f
rtl/common/nd_fifo.sv
dv/formal/fifo/formal_fifo.sv
dv/formal/fifo/tb_formal_fifo.sv
