// ============================================================================
// cghn_snoop_bind.sv : checker binds for the snoop engine and scrubber
// ============================================================================

bind cghn_snoop cghn_snoop_chk #(
    .ENTRIES(ENTRIES)
) u_cghn_snoop_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .soc_hn_instance     (soc_hn_instance),
    .trk_snp_req_valid   (trk_snp_req_valid),
    .trk_snp_req         (trk_snp_req),
    .snp_trk_req_ready   (snp_trk_req_ready),
    .scr_snp_req_valid   (scr_snp_req_valid),
    .scr_snp_req         (scr_snp_req),
    .snp_scr_req_ready   (snp_scr_req_ready),
    .hn_cl_snp_valid     (hn_cl_snp_valid),
    .hn_cl_snp_flit      (hn_cl_snp_flit),
    .cl_hn_snp_credit    (cl_hn_snp_credit),
    .snp_trk_result_valid(snp_trk_result_valid),
    .snp_trk_result      (snp_trk_result),
    .snp_scr_result_valid(snp_scr_result_valid),
    .snp_scr_result      (snp_scr_result),
    .fen_all_active      (fen_all_active),
    .fen_all_join        (fen_all_join),
    .fen_all_fenced      (fen_all_fenced),
    .fen_all_tick        (fen_all_tick),
    .snp_fen_timeout     (snp_fen_timeout),
    .entry_payload       (entry_payload),
    .entry_expiring      (entry_expiring),
    .expired_q           (expired_q),
    .expired_found       (expired_found),
    .expired_onehot      (expired_onehot),
    .expired_index       (expired_index),
    .snp_fen_synd_valid  (snp_fen_synd_valid),
    .snp_fen_synd        (snp_fen_synd),
    .fen_snp_synd_ready  (fen_snp_synd_ready)
);

bind cghn_scrub cghn_scrub_chk u_cghn_scrub_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .scr_trk_probe_valid   (scr_trk_probe_valid),
    .scr_trk_probe_set     (scr_trk_probe_set),
    .trk_scr_probe_ready   (trk_scr_probe_ready),
    .sf_scr_scrub_valid    (sf_scr_scrub_valid),
    .sf_scr_scrub          (sf_scr_scrub),
    .sf_scr_deferred       (sf_scr_deferred),
    .scr_snp_req_valid     (scr_snp_req_valid),
    .scr_snp_req           (scr_snp_req),
    .snp_scr_req_ready     (snp_scr_req_ready),
    .snp_scr_result_valid  (snp_scr_result_valid),
    .snp_scr_result        (snp_scr_result),
    .scr_trk_clear_valid   (scr_trk_clear_valid),
    .scr_trk_clear         (scr_trk_clear),
    .trk_scr_clear_ready   (trk_scr_clear_ready),
    .scr_trk_done_valid    (scr_trk_done_valid),
    .scr_trk_done_idx      (scr_trk_done_idx),
    .scr_reg_deferred_event(scr_reg_deferred_event),
    .scr_reg_clear_count   (scr_reg_clear_count)
);
