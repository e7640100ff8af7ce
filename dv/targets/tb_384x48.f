// Target proxy runs at 384x48 pixels, with occupancy probes
+define+TB_ROWS=384
+define+TB_COLS=48
-f dv/tb/tb_top.f
dv/targets/tb_peak_pkg.sv
dv/targets/tb_peak.sv
dv/targets/tb_peak_report.sv
dv/targets/tb_peak_bind.sv
dv/targets/tb_progress.sv
