-f rtl/slc/cghn_slc.f
-f rtl/macro/macro_sim.f
rtl/prim/cghn_credit.sv
rtl/prim/cghn_ram_1r1w.sv
-f rtl/assert/prim_assert.f
-f rtl/slc/assert/slc_assert.f
