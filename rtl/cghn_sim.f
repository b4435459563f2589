-f rtl/cghn.f
-f rtl/macro/macro_sim.f
-f rtl/assert/assert.f
