// ============================================================================
// cghn_edge_bind.sv : checker binds for the cluster-facing edge units
// ============================================================================

bind cghn_ingress cghn_ingress_chk u_cghn_ingress_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .fen_all_active    (fen_all_active),
    .fen_all_join      (fen_all_join),
    .cl_hn_req_valid   (cl_hn_req_valid),
    .cl_hn_srsp_valid  (cl_hn_srsp_valid),
    .cl_hn_wdat_valid  (cl_hn_wdat_valid),
    .hn_cl_req_credit  (hn_cl_req_credit),
    .hn_cl_srsp_credit (hn_cl_srsp_credit),
    .hn_cl_wdat_credit (hn_cl_wdat_credit),
    .ing_trk_req_valid (ing_trk_req_valid),
    .ing_trk_req       (ing_trk_req),
    .trk_ing_req_ready (trk_ing_req_ready),
    .ing_rsp_err_valid (ing_rsp_err_valid),
    .ing_rsp_err       (ing_rsp_err),
    .rsp_ing_err_ready (rsp_ing_err_ready),
    .ing_fen_synd_valid(ing_fen_synd_valid),
    .ing_fen_synd      (ing_fen_synd),
    .fen_ing_synd_ready(fen_ing_synd_ready),
    .ing_dbuf_wr_valid (ing_dbuf_wr_valid),
    .ing_dbuf_wr       (ing_dbuf_wr),
    .dbuf_ing_wr_ready (dbuf_ing_wr_ready),
    .id_set_valid_s1   (id_set_valid_s1),
    .id_set_txn_s1     (id_set_txn_s1),
    .id_in_use_q       (id_in_use_q),
    .err_valid_s1      (err_valid_s1),
    .err_s1            (err_s1),
    .err_lost_s1       (err_lost_s1),
    .req_synd_valid_s1 (req_synd_valid_s1),
    .req_synd_s1       (req_synd_s1)
);

bind cghn_rsp cghn_rsp_chk u_cghn_rsp_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .fen_all_active        (fen_all_active),
    .fen_all_join          (fen_all_join),
    .cl_hn_rsp_credit      (cl_hn_rsp_credit),
    .cl_hn_dat_credit      (cl_hn_dat_credit),
    .hn_cl_rsp_valid       (hn_cl_rsp_valid),
    .hn_cl_rsp_flit        (hn_cl_rsp_flit),
    .hn_cl_dat_valid       (hn_cl_dat_valid),
    .hn_cl_dat_flit        (hn_cl_dat_flit),
    .trk_rsp_req_valid     (trk_rsp_req_valid),
    .trk_rsp_req           (trk_rsp_req),
    .rsp_trk_req_ready     (rsp_trk_req_ready),
    .ing_rsp_err_valid     (ing_rsp_err_valid),
    .ing_rsp_err           (ing_rsp_err),
    .rsp_ing_err_ready     (rsp_ing_err_ready),
    .rsp_dbuf_rd_valid     (rsp_dbuf_rd_valid),
    .rsp_dbuf_rd           (rsp_dbuf_rd),
    .dbuf_rsp_rd_ready     (dbuf_rsp_rd_ready),
    .dbuf_rsp_rd_data_valid(dbuf_rsp_rd_data_valid),
    .rspq_timeout          (rspq_timeout),
    .datq_timeout          (datq_timeout),
    .rspq_wait_trk         (rspq_wait_trk),
    .rspq_wait_idx         (rspq_wait_idx),
    .rspq_wait_line        (rspq_wait_line),
    .datq_wait_idx         (datq_wait_idx),
    .rsp_fen_timeout       (rsp_fen_timeout),
    .rsp_fen_unique_dirty  (rsp_fen_unique_dirty),
    .rsp_trk_line_valid    (rsp_trk_line_valid),
    .rsp_trk_line_idx      (rsp_trk_line_idx),
    .rsp_fen_err_line_valid(rsp_fen_err_line_valid),
    .rsp_fen_err_line      (rsp_fen_err_line)
);

bind cghn_fence cghn_fence_chk u_cghn_fence_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cl_hn_coh_req          (cl_hn_coh_req),
    .hn_cl_coh_ack          (hn_cl_coh_ack),
    .sf_all_init_done       (sf_all_init_done),
    .fen_all_active         (fen_all_active),
    .fen_all_ack_next       (fen_all_ack_next),
    .trk_fen_busy           (trk_fen_busy),
    .ing_fen_req_pending    (ing_fen_req_pending),
    .ing_fen_err_pending    (ing_fen_err_pending),
    .rsp_fen_err_pending    (rsp_fen_err_pending),
    .rsp_fen_unique_dirty   (rsp_fen_unique_dirty),
    .fen_all_join           (fen_all_join),
    .fen_all_fenced         (fen_all_fenced),
    .reg_fen_unfence_valid  (reg_fen_unfence_valid),
    .reg_fen_unfence_cluster(reg_fen_unfence_cluster),
    .fen_reg_coh_state      (fen_reg_coh_state),
    .fen_trk_walk_valid     (fen_trk_walk_valid),
    .fen_trk_walk           (fen_trk_walk),
    .trk_fen_walk_ready     (trk_fen_walk_ready),
    .fen_reg_synd_valid     (fen_reg_synd_valid),
    .reg_fen_synd_pop       (reg_fen_synd_pop)
);

bind cghn_regs cghn_regs_chk u_cghn_regs_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .apb_hn_psel            (apb_hn_psel),
    .apb_hn_penable         (apb_hn_penable),
    .apb_hn_pwrite          (apb_hn_pwrite),
    .hn_apb_prdata          (hn_apb_prdata),
    .hn_apb_pready          (hn_apb_pready),
    .hn_apb_pslverr         (hn_apb_pslverr),
    .reg_fen_unfence_valid  (reg_fen_unfence_valid),
    .reg_fen_unfence_cluster(reg_fen_unfence_cluster),
    .hn_soc_irq             (hn_soc_irq)
);

bind cghn_rsp_datq cghn_rsp_datq_chk u_cghn_rsp_datq_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rsp_dbuf_rd_valid     (rsp_dbuf_rd_valid),
    .dbuf_rsp_rd_data_valid(dbuf_rsp_rd_data_valid),
    .unpaid_s1             (unpaid_s1),
    .held_q                (held_q),
    .credit_avail          (credit_avail),
    .credit_take           (credit_take),
    .fen_rsp_active        (fen_rsp_active),
    .fen_rsp_ack_next      (fen_rsp_ack_next),
    .hn_cl_dat_valid       (hn_cl_dat_valid),
    .hn_cl_dat_flit        (hn_cl_dat_flit)
);

// Response queues keep their own slots, with the FIFO checks
bind cghn_rsp_rspq cghn_fifo_chk #(
    .DEPTH(TRK_QUEUE_DEPTH),
    .WIDTH($bits(trk_head))
) u_trk_queue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(trk_rsp_push_valid),
    .push_ready(rsp_trk_push_ready),
    .pop_valid (trk_head_valid),
    .pop_ready (trk_pop),
    .pop_data  (trk_head),
    .count     (trk_count_q)
);

bind cghn_rsp_datq cghn_fifo_chk #(
    .DEPTH(QUEUE_DEPTH),
    .WIDTH($bits(head))
) u_queue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(trk_dat_push_valid),
    .push_ready(rsp_trk_push_ready),
    .pop_valid (head_valid),
    .pop_ready (head_pop),
    .pop_data  (head),
    .count     (count_q)
);
