rtl/cghn_pkg.sv
rtl/prim/cghn_fifo.sv
rtl/prim/cghn_first_one.sv
rtl/prim/cghn_first_one_prefix.sv
rtl/prim/cghn_rst_sync.sv
rtl/prim/cghn_rr_arb.sv
rtl/prim/cghn_credit.sv
rtl/prim/cghn_credit_sat.sv
rtl/prim/cghn_ram_1p.sv
rtl/prim/cghn_ram_1r1w.sv
rtl/cghn_ing_credit.sv
rtl/cghn_ing_idtable.sv
rtl/cghn_ing_req.sv
rtl/cghn_ing_srsp.sv
rtl/cghn_ing_wdat_track.sv
rtl/cghn_ing_wdat.sv
rtl/cghn_ing_err.sv
rtl/cghn_ing_synd.sv
rtl/cghn_ingress.sv
rtl/cghn_trk_pkg.sv
rtl/cghn_trk_pick.sv
rtl/cghn_trk_stage.sv
rtl/cghn_trk_entry.sv
rtl/cghn_trk_admit.sv
rtl/cghn_tracker.sv
rtl/cghn_sf_init.sv
rtl/cghn_sf_slots.sv
rtl/cghn_sf_bank.sv
rtl/cghn_sf_way.sv
rtl/cghn_sf_norm.sv
rtl/cghn_sf_victim.sv
rtl/cghn_sf_table.sv
rtl/cghn_sf_update.sv
rtl/cghn_sf_lost.sv
rtl/cghn_sf_decide.sv
rtl/cghn_sf.sv
rtl/cghn_snp_entry.sv
rtl/cghn_snp_port.sv
rtl/cghn_snp_synd.sv
rtl/cghn_snp_result_arb.sv
rtl/cghn_snoop.sv
rtl/cghn_scrub.sv
rtl/cghn_mem_match.sv
rtl/cghn_mem_wtab.sv
rtl/cghn_mem_ar.sv
rtl/cghn_mem_r.sv
rtl/cghn_mem_w.sv
rtl/cghn_mem_b.sv
rtl/cghn_mem_flush.sv
rtl/cghn_mem.sv
rtl/cghn_dbuf_bank.sv
rtl/cghn_dbuf.sv
rtl/cghn_rsp_age.sv
rtl/cghn_rsp_rspq.sv
rtl/cghn_rsp_datq.sv
rtl/cghn_rsp.sv
rtl/cghn_fen_coh.sv
rtl/cghn_fen_walk.sv
rtl/cghn_fen_tick.sv
rtl/cghn_fen_synd.sv
rtl/cghn_fence.sv
rtl/cghn_reg_counter.sv
rtl/cghn_regs.sv
rtl/cghn_top.sv
