// Record crossing check in the periphery

bind nd_periphery nd_crossing_check u_crossing_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .header_i      (build_valid && build_ready && (build_item.kind == BuildHeader)),
    .window_start_i(build_item.entry.window_start),
    .record_i      (build_valid && build_ready && (build_item.kind == BuildRecord)),
    .stamp_low_i   (build_item.stamp_low),
    .window_code_i (u_trigger_unit.u_broadcast.window_code_q)
);
