// ============================================================================
// cghn_slc_ctrl_bind.sv : checker binds for registers and walks
// ============================================================================

bind cghn_slc_regs cghn_slc_regs_chk u_cghn_slc_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .apb_slc_psel     (apb_slc_psel),
    .apb_slc_penable  (apb_slc_penable),
    .apb_slc_pwrite   (apb_slc_pwrite),
    .apb_slc_paddr    (apb_slc_paddr),
    .apb_slc_pwdata   (apb_slc_pwdata),
    .slc_apb_prdata   (slc_apb_prdata),
    .slc_apb_pready   (slc_apb_pready),
    .slc_apb_pslverr  (slc_apb_pslverr),
    .slc_soc_irq      (slc_soc_irq),
    .reg_mnt_cmd_valid(reg_mnt_cmd_valid),
    .reg_mnt_cmd_kind (reg_mnt_cmd_kind),
    .reg_mnt_cmd_all  (reg_mnt_cmd_all),
    .reg_mnt_cmd_part (reg_mnt_cmd_part),
    .mnt_reg_busy     (mnt_reg_busy),
    .mnt_reg_init_done(mnt_reg_init_done),
    .maint_done_q     (maint_done_q),
    .irq_walk_done_q  (irq_status_q[IRQ_WALK_DONE]),
    .log_count        (log_count)
);

bind cghn_slc_maint cghn_slc_maint_chk u_cghn_slc_maint_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .mnt_tag_op_valid  (mnt_tag_op_valid),
    .mnt_tag_op        (mnt_tag_op),
    .tag_mnt_op_ready  (tag_mnt_op_ready),
    .mem_mnt_walk_bdone(mem_mnt_walk_bdone),
    .tag_bank_free     (tag_bank_free),
    .tag_res_valid_s3  (tag_res_valid_s3),
    .tag_res_s3        (tag_res_s3),
    .reg_mnt_cmd_valid (reg_mnt_cmd_valid),
    .reg_mnt_cmd_kind  (reg_mnt_cmd_kind),
    .mnt_reg_busy      (mnt_reg_busy),
    .mnt_reg_done      (mnt_reg_done),
    .mnt_reg_init_done (mnt_reg_init_done),
    .mnt_ing_init_done (mnt_ing_init_done)
);
