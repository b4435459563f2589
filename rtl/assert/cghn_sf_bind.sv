// ============================================================================
// cghn_sf_bind.sv : checker bind for the snoop filter
// ============================================================================

bind cghn_sf cghn_sf_chk u_cghn_sf_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sf_all_init_done    (sf_all_init_done),
    .sf_trk_bank_ready   (sf_trk_bank_ready),
    .trk_sf_op_valid     (trk_sf_op_valid),
    .trk_sf_op           (trk_sf_op),
    .trk_sf_int_valid    (trk_sf_int_valid),
    .fen_all_fenced      (fen_all_fenced),
    .sf_trk_dec_valid    (sf_trk_dec_valid),
    .sf_trk_dec          (sf_trk_dec),
    .sf_trk_backinv_valid(sf_trk_backinv_valid),
    .sf_trk_backinv      (sf_trk_backinv),
    .sf_scr_scrub_valid  (sf_scr_scrub_valid),
    .sf_scr_deferred     (sf_scr_deferred),
    .sf_fen_walk_ack     (sf_fen_walk_ack),
    .sf_mem_rd_valid     (sf_mem_rd_valid),
    .bank_write_w        (bank_write_w),
    .valid_d             (valid_d),
    .op_d                (op_d),
    .set_in_d            (set_in_d),
    .age_in_d            (age_in_d),
    .tag_equal_in_d      (tag_equal_in_d),
    .pinned_in_d         (pinned_in_d),
    .new_set_d           (new_set_d),
    .new_age_d           (new_age_d),
    .lost_insert_d       (lost_insert_d),
    .lost_insert_entry_d (lost_insert_entry_d)
);
