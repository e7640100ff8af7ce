// Target runs at 64x64 pixels, with occupancy probes
-f dv/top/chip/tb_64x64.f
dv/targets/tb_peak_pkg.sv
dv/targets/tb_peak.sv
dv/targets/tb_peak_report.sv
dv/targets/tb_peak_bind.sv
dv/targets/tb_progress.sv
