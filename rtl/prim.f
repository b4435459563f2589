rtl/prim/cghn_fifo.sv
rtl/prim/cghn_first_one.sv
rtl/prim/cghn_first_one_prefix.sv
rtl/prim/cghn_rr_arb.sv
rtl/prim/cghn_credit.sv
rtl/prim/cghn_credit_sat.sv
rtl/prim/cghn_ram_1p.sv
rtl/prim/cghn_ram_1r1w.sv
