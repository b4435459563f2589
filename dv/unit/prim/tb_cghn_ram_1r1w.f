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
dv/unit/prim/tb_cghn_ram_1r1w_case.sv
dv/unit/prim/tb_cghn_ram_1r1w.sv
