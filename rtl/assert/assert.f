-f rtl/assert/prim_assert.f
rtl/assert/cghn_ingress_chk.sv
rtl/assert/cghn_rsp_chk.sv
rtl/assert/cghn_rsp_datq_chk.sv
rtl/assert/cghn_fence_chk.sv
rtl/assert/cghn_regs_chk.sv
rtl/assert/cghn_edge_bind.sv
rtl/assert/cghn_ing_synd_chk.sv
rtl/assert/cghn_ing_synd_bind.sv
rtl/assert/cghn_snoop_chk.sv
rtl/assert/cghn_scrub_chk.sv
rtl/assert/cghn_snoop_bind.sv
rtl/assert/cghn_snp_synd_chk.sv
rtl/assert/cghn_snp_synd_bind.sv
rtl/assert/cghn_mem_chk.sv
rtl/assert/cghn_dbuf_chk.sv
rtl/assert/cghn_mem_bind.sv
rtl/assert/cghn_tracker_chk.sv
rtl/assert/cghn_tracker_bind.sv
rtl/assert/cghn_fifo_formal_sva.sv
rtl/assert/cghn_credit_formal_sva.sv
rtl/assert/cghn_rr_arb_formal_sva.sv
rtl/assert/cghn_fence_formal_sva.sv
rtl/assert/cghn_ing_req_formal_sva.sv
rtl/assert/cghn_ingress_formal_sva.sv
rtl/assert/cghn_dbuf_formal_sva.sv
rtl/assert/cghn_mem_formal_sva.sv
rtl/assert/cghn_tracker_formal_sva.sv
rtl/assert/cghn_formal_bind.sv
rtl/assert/cghn_sf_chk.sv
rtl/assert/cghn_sf_bind.sv
rtl/assert/cghn_sf_lost_chk.sv
rtl/assert/cghn_sf_lost_bind.sv
