// Event order checks in the periphery

bind nd_periphery nd_order_check u_order_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .accept_i        (u_trigger_unit.accept),
    .accept_tag_i    (u_trigger_unit.u_table.next_tag_q),
    .accept_ext_tag_i(u_trigger_unit.cand_ext_tag),
    .accept_l1id_i   (u_trigger_unit.u_table.l1id_now),
    .emit_i          (emit),
    .emit_tag_i      (emit_tag),
    .header_i        (build_valid && build_ready && (build_item.kind == BuildHeader)),
    .header_entry_i  (build_item.entry)
);
