rtl/cghn_pkg.sv
rtl/cghn_sf_lost.sv
rtl/assert/cghn_sf_lost_chk.sv
rtl/assert/cghn_sf_lost_bind.sv
dv/unit/lost/tb_cghn_sf_lost.sv
