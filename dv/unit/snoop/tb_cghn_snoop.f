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
rtl/cghn_rsp_age.sv
rtl/cghn_snp_entry.sv
rtl/cghn_snp_port.sv
rtl/cghn_snp_synd.sv
rtl/cghn_snp_result_arb.sv
rtl/cghn_snoop.sv
rtl/cghn_scrub.sv
rtl/assert/cghn_fifo_chk.sv
rtl/assert/cghn_credit_chk.sv
rtl/assert/cghn_rr_arb_chk.sv
rtl/assert/cghn_ram_1p_chk.sv
rtl/assert/cghn_ram_1r1w_chk.sv
rtl/assert/cghn_prim_bind.sv
rtl/assert/cghn_first_one_prefix_chk.sv
rtl/assert/cghn_snoop_chk.sv
rtl/assert/cghn_scrub_chk.sv
rtl/assert/cghn_snoop_bind.sv
dv/unit/snoop/tb_cghn_snoop.sv
