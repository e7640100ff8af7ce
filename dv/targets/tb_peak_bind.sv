// Occupancy probes of the target runs
bind nd_trigger_table tb_peak #(
    .KIND(tb_peak_pkg::PeakTriggerTable)
) u_peak_table (
    .rst_ni (rst_ni),
    .value_i(32'(occupancy_o))
);

bind nd_eoc_buffer tb_peak #(
    .KIND(tb_peak_pkg::PeakEocBuffer)
) u_peak_eoc (
    .rst_ni (rst_ni),
    .value_i(32'(count))
);

bind nd_core_ctrl tb_peak #(
    .KIND(tb_peak_pkg::PeakCoreQueue)
) u_peak_queue (
    .rst_ni (rst_ni),
    .value_i(32'(queue_count))
);

bind nd_payload_buffer tb_peak #(
    .KIND(tb_peak_pkg::PeakPayloadBuffer)
) u_peak_payload (
    .rst_ni (rst_ni),
    .value_i(32'(stored_q))
);

bind nd_payload_buffer tb_peak #(
    .KIND(tb_peak_pkg::PeakPayloadQueue)
) u_peak_payload_queue (
    .rst_ni (rst_ni),
    .value_i(32'(queue_count))
);

bind nd_top tb_peak_report u_peak_report ();

bind nd_top tb_progress u_progress (.clk_i(clk_i));
