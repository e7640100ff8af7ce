// Timeout bounds in the event builder

bind nd_event_builder nd_timeout_check #(
    .NUM_COLUMNS(NUM_COLUMNS)
) u_timeout_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .waiting_i      (starved),
    .wait_column_i  (stop_column),
    .timeout_i      (send_timeout),
    .build_timeout_i(build_timeout_i),
    .owing_i        (skipping),
    .ontime_done_i  (group_pop),
    .apply_i        (apply),
    .apply_column_i (apply_column),
    .bound_hit_i    (bound_hit),
    .resync_bound_i (resync_bound_i)
);
