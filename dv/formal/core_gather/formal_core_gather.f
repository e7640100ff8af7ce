rtl/pkg/nd_pkg.sv
rtl/common/nd_fifo.sv
rtl/matrix/nd_region_buffer.sv
rtl/matrix/nd_core_chain.sv
rtl/matrix/nd_core_ctrl.sv
dv/formal/core_gather/formal_core_gather.sv
