// ============================================================================
// cghn_sf_lost_bind.sv : checker bind for the lost-line table
// ============================================================================

bind cghn_sf_lost cghn_sf_lost_chk u_cghn_sf_lost_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .sf_lost_insert_d      (sf_lost_insert_d),
    .sf_lost_insert_entry_d(sf_lost_insert_entry_d),
    .sf_lost_clear_d       (sf_lost_clear_d),
    .lost_sf_hit_d         (lost_sf_hit_d),
    .lost_sf_full_d        (lost_sf_full_d),
    .lost_sf_probe_room_d  (lost_sf_probe_room_d),
    .sf_lost_poison_d      (sf_lost_poison_d),
    .sf_reg_lost_status    (sf_reg_lost_status),
    .valid_q               (valid_q),
    .entry_q               (entry_q),
    .insert_onehot         (insert_onehot),
    .clear_vector          (clear_vector),
    .filter_q              (filter_q)
);
