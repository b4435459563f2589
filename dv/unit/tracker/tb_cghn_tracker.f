rtl/cghn_pkg.sv
rtl/prim/cghn_fifo.sv
rtl/prim/cghn_first_one.sv
rtl/prim/cghn_first_one_prefix.sv
rtl/prim/cghn_rr_arb.sv
rtl/cghn_trk_pkg.sv
rtl/cghn_trk_pick.sv
rtl/cghn_trk_stage.sv
rtl/cghn_trk_entry.sv
rtl/cghn_trk_admit.sv
rtl/cghn_tracker.sv
rtl/assert/cghn_tracker_chk.sv
rtl/assert/cghn_tracker_bind.sv
dv/unit/tracker/tb_cghn_tracker_env.sv
dv/unit/tracker/tb_cghn_tracker.sv
