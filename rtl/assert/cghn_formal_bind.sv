// ============================================================================
// cghn_formal_bind.sv : binds of the proved-property checkers
// ============================================================================

// ============================================================================
// Primitives
// ============================================================================

bind cghn_fifo cghn_fifo_formal_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_cghn_fifo_formal_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);

bind cghn_credit cghn_credit_formal_sva #(
    .MAX(MAX)
) u_cghn_credit_formal_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .credit_clear (credit_clear),
    .credit_return(credit_return),
    .credit_take  (credit_take),
    .credit_count (credit_count)
);

bind cghn_rr_arb cghn_rr_arb_formal_sva #(
    .N(N)
) u_cghn_rr_arb_formal_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .arb_req      (arb_req),
    .arb_advance  (arb_advance),
    .arb_gnt      (arb_gnt),
    .arb_gnt_index(arb_gnt_index)
);

// ============================================================================
// Fence control
// ============================================================================

bind cghn_fence cghn_fence_formal_sva u_cghn_fence_formal_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .sf_all_init_done       (sf_all_init_done),
    .hn_cl_coh_ack          (hn_cl_coh_ack),
    .fen_all_join           (fen_all_join),
    .fen_all_fenced         (fen_all_fenced),
    .fen_reg_coh_state      (fen_reg_coh_state),
    .ing_fen_req_pending    (ing_fen_req_pending),
    .ing_fen_err_pending    (ing_fen_err_pending),
    .rsp_fen_err_pending    (rsp_fen_err_pending),
    .cl_hn_coh_req          (cl_hn_coh_req),
    .rsp_fen_unique_dirty   (rsp_fen_unique_dirty),
    .reg_fen_unfence_valid  (reg_fen_unfence_valid),
    .reg_fen_unfence_cluster(reg_fen_unfence_cluster)
);

// ============================================================================
// Ingress
// ============================================================================

bind cghn_ing_req cghn_ing_req_formal_sva u_cghn_ing_req_formal_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .cl_hn_req_valid (cl_hn_req_valid),
    .hn_cl_req_credit(hn_cl_req_credit),
    .fen_ing_active  (fen_ing_active),
    .fen_ing_join    (fen_ing_join),
    .accept_s1       (accept_s1),
    .refuse_s1       (refuse_s1),
    .check_refuse_s1 (check_refuse_s1),
    .ing_err_full    (ing_err_full),
    .in_push_ready   (in_push_ready),
    .in_push         (in_push),
    .in_pop          (in_pop),
    .in_count        (in_count),
    .ing_set_valid_s1(ing_set_valid_s1),
    .fifo_push_ready (fifo_push_ready),
    .fifo_push       (fifo_push),
    .bypass_take_s1  (bypass_take_s1),
    .fifo_pop        (fifo_pop),
    .fifo_count      (fifo_count)
);

bind cghn_ingress cghn_ingress_formal_sva u_cghn_ingress_formal_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .fen_all_active        (fen_all_active),
    .id_set_valid_s1       (id_set_valid_s1),
    .id_set_txn_s1         (id_set_txn_s1),
    .rsp_ing_rsp_free_valid(rsp_ing_rsp_free_valid),
    .rsp_ing_rsp_free_txn  (rsp_ing_rsp_free_txn),
    .rsp_ing_dat_free_valid(rsp_ing_dat_free_valid),
    .rsp_ing_dat_free_txn  (rsp_ing_dat_free_txn)
);

// ============================================================================
// Memory port and data buffer
// ============================================================================

bind cghn_mem cghn_mem_formal_sva u_cghn_mem_formal_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .trk_mem_flush_valid     (trk_mem_flush_valid),
    .trk_mem_flush           (trk_mem_flush),
    .mem_trk_flush_ready     (mem_trk_flush_ready),
    .mem_trk_flush_done_valid(mem_trk_flush_done_valid),
    .mem_trk_flush_done      (mem_trk_flush_done),
    .mem_dbuf_rd_valid       (mem_dbuf_rd_valid),
    .mem_dbuf_rd             (mem_dbuf_rd),
    .dbuf_mem_rd_ready       (dbuf_mem_rd_ready),
    .dbuf_mem_rd_data_valid  (dbuf_mem_rd_data_valid),
    .dbuf_mem_rd_data        (dbuf_mem_rd_data),
    .hn_axi_arvalid          (hn_axi_arvalid),
    .axi_hn_arready          (axi_hn_arready),
    .hn_axi_araddr           (hn_axi_araddr),
    .hn_axi_awvalid          (hn_axi_awvalid),
    .axi_hn_awready          (axi_hn_awready),
    .hn_axi_awid             (hn_axi_awid),
    .hn_axi_awaddr           (hn_axi_awaddr),
    .hn_axi_wvalid           (hn_axi_wvalid),
    .axi_hn_wready           (axi_hn_wready),
    .hn_axi_wdata            (hn_axi_wdata),
    .hn_axi_wlast            (hn_axi_wlast),
    .axi_hn_bvalid           (axi_hn_bvalid),
    .hn_axi_bready           (hn_axi_bready),
    .axi_hn_bid              (axi_hn_bid),
    .table_valid             (table_valid),
    .table_line              (table_line),
    .table_trk               (table_trk),
    .aw_take_valid           (aw_take_valid),
    .aw_take_id              (aw_take_id)
);

bind cghn_dbuf cghn_dbuf_formal_sva #(
    .PORTS(PORTS)
) u_cghn_dbuf_formal_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .bank_wr_req(bank_wr_req),
    .bank_wr_gnt(bank_wr_gnt),
    .bank_rd_req(bank_rd_req),
    .bank_rd_gnt(bank_rd_gnt),
    .wr_ready   (wr_ready),
    .rd_ready   (rd_ready)
);

// ============================================================================
// Tracker
// ============================================================================

bind cghn_tracker cghn_tracker_formal_sva u_cghn_tracker_formal_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .entry_phase    (entry_phase),
    .entry_kind     (entry_kind),
    .entry_line     (entry_line),
    .admit_new_valid(admit_new_valid),
    .admit_new_idx  (admit_new_idx),
    .retire_valid   (retire_valid_q),
    .retire_grant   (retire_grant_q)
);
