rtl/cghn_pkg.sv
rtl/macro/fakeram7_256x256.sv
rtl/macro/fakeram_512x8.sv
rtl/macro/fakeregfile_64x64.sv
rtl/prim/cghn_fifo.sv
rtl/prim/cghn_first_one.sv
rtl/prim/cghn_first_one_prefix.sv
rtl/prim/cghn_rr_arb.sv
rtl/prim/cghn_credit.sv
rtl/prim/cghn_credit_sat.sv
rtl/prim/cghn_ram_1p.sv
rtl/prim/cghn_ram_1r1w.sv
rtl/assert/cghn_fifo_chk.sv
rtl/assert/cghn_credit_chk.sv
rtl/assert/cghn_rr_arb_chk.sv
rtl/assert/cghn_ram_1p_chk.sv
rtl/assert/cghn_ram_1r1w_chk.sv
rtl/assert/cghn_prim_bind.sv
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
rtl/assert/cghn_mem_chk.sv
rtl/assert/cghn_dbuf_chk.sv
rtl/assert/cghn_mem_bind.sv
dv/unit/mem/tb_cghn_mem_axi.sv
dv/unit/mem/tb_cghn_mem.sv
