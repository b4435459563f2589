rtl/prim/cghn_first_one.sv
dv/unit/prim/tb_cghn_first_one_case.sv
dv/unit/prim/tb_cghn_first_one.sv
