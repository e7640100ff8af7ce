// Common cells, paths from the repository root
+incdir+rtl/pkg
rtl/common/nd_fifo.sv
rtl/common/nd_ram_1r1w.sv
rtl/common/nd_ram_1r1w_tile.sv
rtl/common/nd_ram_1rw.sv
rtl/common/nd_ram_1rw_tile.sv
rtl/common/nd_clock_gate.sv
rtl/common/nd_sync.sv
rtl/common/nd_reset_sync.sv
rtl/common/nd_release_pipe.sv
rtl/common/nd_pipe.sv
rtl/common/nd_floor_fanout.sv
rtl/common/nd_floor_release.sv
rtl/common/nd_floor_sum.sv
rtl/common/nd_tmr_copy.sv
rtl/common/nd_tmr_reg.sv
-f rtl/macros.f
