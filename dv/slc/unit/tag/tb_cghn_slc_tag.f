rtl/macro/fakeram7_256x256.sv
rtl/macro/fakeram_512x8.sv
rtl/slc/cghn_slc_pkg.sv
rtl/prim/cghn_first_one.sv
rtl/prim/cghn_first_one_prefix.sv
rtl/prim/cghn_rr_arb.sv
rtl/prim/cghn_ram_1p.sv
rtl/slc/cghn_slc_tag_bank.sv
rtl/slc/cghn_slc_tag_victim.sv
rtl/slc/cghn_slc_tag_credit.sv
rtl/slc/cghn_slc_tag_count.sv
rtl/slc/cghn_slc_tag_decide.sv
rtl/slc/cghn_slc_tag.sv
rtl/slc/assert/cghn_slc_tag_chk.sv
rtl/slc/assert/cghn_slc_tag_bind.sv
dv/slc/unit/tag/tb_cghn_slc_tag.sv
