rtl/macro/fakeram7_256x256.sv
rtl/macro/fakeram_512x8.sv
rtl/macro/fakeregfile_64x64.sv
rtl/cghn_pkg.sv
rtl/prim/cghn_fifo.sv
rtl/prim/cghn_first_one.sv
rtl/prim/cghn_first_one_prefix.sv
rtl/prim/cghn_rr_arb.sv
rtl/prim/cghn_credit.sv
rtl/prim/cghn_credit_sat.sv
rtl/prim/cghn_ram_1p.sv
rtl/prim/cghn_ram_1r1w.sv
rtl/cghn_ing_credit.sv
rtl/cghn_ing_idtable.sv
rtl/cghn_ing_req.sv
rtl/cghn_ing_srsp.sv
rtl/cghn_ing_wdat.sv
rtl/cghn_ing_wdat_track.sv
rtl/cghn_ing_err.sv
rtl/cghn_ing_synd.sv
rtl/cghn_ingress.sv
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
rtl/assert/cghn_fifo_chk.sv
rtl/assert/cghn_credit_chk.sv
rtl/assert/cghn_rr_arb_chk.sv
rtl/assert/cghn_ram_1p_chk.sv
rtl/assert/cghn_ram_1r1w_chk.sv
rtl/assert/cghn_prim_bind.sv
rtl/assert/cghn_ingress_chk.sv
rtl/assert/cghn_rsp_chk.sv
rtl/assert/cghn_rsp_datq_chk.sv
rtl/assert/cghn_fence_chk.sv
rtl/assert/cghn_regs_chk.sv
rtl/assert/cghn_edge_bind.sv
rtl/assert/cghn_ing_synd_chk.sv
rtl/assert/cghn_ing_synd_bind.sv
dv/unit/edge/tb_cghn_ingress.sv
