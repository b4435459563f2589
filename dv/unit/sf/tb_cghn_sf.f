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
rtl/cghn_sf_init.sv
rtl/cghn_sf_slots.sv
rtl/cghn_sf_bank.sv
rtl/cghn_sf_norm.sv
rtl/cghn_sf_way.sv
rtl/cghn_sf_victim.sv
rtl/cghn_sf_table.sv
rtl/cghn_sf_update.sv
rtl/cghn_sf_lost.sv
rtl/cghn_sf_decide.sv
rtl/cghn_sf.sv
rtl/assert/cghn_fifo_chk.sv
rtl/assert/cghn_credit_chk.sv
rtl/assert/cghn_rr_arb_chk.sv
rtl/assert/cghn_ram_1p_chk.sv
rtl/assert/cghn_ram_1r1w_chk.sv
rtl/assert/cghn_prim_bind.sv
rtl/assert/cghn_sf_chk.sv
rtl/assert/cghn_sf_bind.sv
rtl/assert/cghn_sf_lost_chk.sv
rtl/assert/cghn_sf_lost_bind.sv
dv/unit/sf/tb_cghn_sf.sv
