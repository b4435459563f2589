rtl/assert/cghn_fifo_chk.sv
rtl/assert/cghn_credit_chk.sv
rtl/assert/cghn_rr_arb_chk.sv
rtl/assert/cghn_ram_1p_chk.sv
rtl/assert/cghn_ram_1r1w_chk.sv
rtl/assert/cghn_prim_bind.sv
rtl/assert/cghn_first_one_prefix_chk.sv
rtl/assert/cghn_first_one_prefix_bind.sv
