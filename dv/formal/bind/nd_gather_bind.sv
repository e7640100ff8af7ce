// Slot ownership checks in every core

bind nd_core nd_gather_check u_gather_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .core_edge_i   (core_enable),
    .slot_i        (region_slots),
    .record_i      (u_ctrl.select_q && u_ctrl.queue_push),
    .passed_i      (u_ctrl.select_q && u_ctrl.stage_passed_q && !u_ctrl.flush),
    .end_of_tag_i  (u_ctrl.end_of_tag_q && u_ctrl.queue_push),
    .region_i      (u_ctrl.selected_region),
    .slot_index_i  (u_ctrl.selected_slot),
    .tag_i         (u_ctrl.stage_tag_q),
    .decide_i      (crossing_stb_i && word_q.decide_valid && !word_q.flush),
    .decide_first_i(word_q.first_tag),
    .decide_count_i(word_q.tag_count),
    .close_i       (crossing_stb_i && word_q.close_valid),
    .close_tag_i   (word_q.close_tag)
);
