+incdir+rtl/slc/assert
rtl/slc/cghn_slc_pkg.sv
rtl/prim/cghn_first_one.sv
rtl/prim/cghn_first_one_prefix.sv
rtl/prim/cghn_rr_arb.sv
rtl/slc/cghn_slc_trk_entry.sv
rtl/slc/cghn_slc_trk_admit.sv
rtl/slc/cghn_slc_trk_lock.sv
rtl/slc/cghn_slc_trk_walk.sv
rtl/slc/cghn_slc_tracker.sv
rtl/slc/assert/cghn_slc_tracker_chk.sv
rtl/slc/assert/cghn_slc_tracker_bind.sv
dv/slc/unit/tracker/tb_cghn_slc_tracker.sv
