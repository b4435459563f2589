rtl/slc/cghn_slc_pkg.sv
rtl/prim/cghn_fifo.sv
rtl/prim/cghn_first_one.sv
rtl/prim/cghn_first_one_prefix.sv
rtl/prim/cghn_rst_sync.sv
rtl/prim/cghn_rr_arb.sv
rtl/prim/cghn_ram_1p.sv
rtl/slc/cghn_slc_ing_wdat.sv
rtl/slc/cghn_slc_ingress.sv
rtl/slc/cghn_slc_trk_admit.sv
rtl/slc/cghn_slc_trk_entry.sv
rtl/slc/cghn_slc_trk_lock.sv
rtl/slc/cghn_slc_trk_walk.sv
rtl/slc/cghn_slc_tracker.sv
rtl/slc/cghn_slc_tag_bank.sv
rtl/slc/cghn_slc_tag_count.sv
rtl/slc/cghn_slc_tag_credit.sv
rtl/slc/cghn_slc_tag_victim.sv
rtl/slc/cghn_slc_tag_decide.sv
rtl/slc/cghn_slc_tag.sv
rtl/slc/cghn_slc_data_queue.sv
rtl/slc/cghn_slc_data.sv
rtl/slc/cghn_slc_lbuf.sv
rtl/slc/cghn_slc_mem_ar.sv
rtl/slc/cghn_slc_mem_owt.sv
rtl/slc/cghn_slc_mem_r.sv
rtl/slc/cghn_slc_mem_w.sv
rtl/slc/cghn_slc_mem.sv
rtl/slc/cghn_slc_rsp.sv
rtl/slc/cghn_slc_maint.sv
rtl/slc/cghn_slc_reg_log.sv
rtl/slc/cghn_slc_reg_part.sv
rtl/slc/cghn_slc_regs.sv
rtl/slc/cghn_slc_top.sv
