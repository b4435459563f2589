# ============================================================================
# cghn_slc_tracker.sby : slice tracker order, line and lock check
# ============================================================================

# Bounded from reset at a build below the min one (16 sets, 2 ways, 4
# entries), order to a depth of eleven cycles and the lock CAM to nine. A
# request spends one cycle between the free-entry pick and admission.

[tasks]
order
locks

[options]
mode bmc
order: depth 11
locks: depth 9

[engines]
abc bmc3

[script]
order: read_slang -DCGHN_FORMAL_ORDER_ONLY -DCGHN_SLC_SETS=16 -DCGHN_SLC_WAYS=2 -DCGHN_SLC_TRK_DEPTH=4 -DCGHN_SLC_PARTITIONS=2 --top cghn_slc_tracker -f files.f cghn_slc_tracker_props.sv
locks: read_slang -DCGHN_FORMAL_LOCKS_ONLY -DCGHN_SLC_SETS=16 -DCGHN_SLC_WAYS=2 -DCGHN_SLC_TRK_DEPTH=4 -DCGHN_SLC_PARTITIONS=2 --top cghn_slc_tracker -f files.f cghn_slc_tracker_props.sv
prep -top cghn_slc_tracker
delete -output cghn_slc_tracker/o:*
opt_clean

[file files.f]
cghn_slc_pkg.sv
cghn_first_one.sv
cghn_first_one_prefix.sv
cghn_rr_arb.sv
cghn_slc_trk_admit.sv
cghn_slc_trk_entry.sv
cghn_slc_trk_lock.sv
cghn_slc_trk_walk.sv
cghn_slc_tracker.sv

[files]
../rtl/slc/cghn_slc_pkg.sv
../rtl/prim/cghn_first_one.sv
../rtl/prim/cghn_first_one_prefix.sv
../rtl/prim/cghn_rr_arb.sv
../rtl/slc/cghn_slc_trk_admit.sv
../rtl/slc/cghn_slc_trk_entry.sv
../rtl/slc/cghn_slc_trk_lock.sv
../rtl/slc/cghn_slc_trk_walk.sv
../rtl/slc/cghn_slc_tracker.sv
../rtl/slc/assert/cghn_slc_tracker_shadow_order.svh
../rtl/slc/assert/cghn_slc_tracker_shadow_lock.svh
../rtl/slc/assert/cghn_slc_tracker_line_view.svh
cghn_slc_tracker_props.sv
