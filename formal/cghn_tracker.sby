# ============================================================================
# cghn_tracker.sby : tracker same-line order and entry use check
# ============================================================================

# The entry use properties are proved in full. Line order is checked from
# reset to a depth of nine cycles only, which fits the run time. A new
# request spends one of them in the admission register.

[tasks]
entries
order

[options]
entries: mode prove
order:   mode bmc
order:   depth 9

[engines]
entries: abc pdr
order:   abc bmc3

[script]
entries: read_slang -DCGHN_FORMAL_ENTRIES_ONLY -DCGHN_N_CLUSTERS=2 -DCGHN_SF_SETS=256 -DCGHN_SF_WAYS=4 -DCGHN_TRK_DEPTH=16 --top cghn_tracker -f files.f cghn_tracker_props.sv
order:   read_slang -DCGHN_FORMAL_ORDER_ONLY -DCGHN_N_CLUSTERS=2 -DCGHN_SF_SETS=256 -DCGHN_SF_WAYS=4 -DCGHN_TRK_DEPTH=16 --top cghn_tracker -f files.f cghn_tracker_props.sv
prep -top cghn_tracker
delete -output cghn_tracker/o:*
opt_clean

[file files.f]
cghn_pkg.sv
cghn_trk_pkg.sv
cghn_fifo.sv
cghn_first_one.sv
cghn_first_one_prefix.sv
cghn_rr_arb.sv
cghn_trk_pick.sv
cghn_trk_stage.sv
cghn_trk_admit.sv
cghn_trk_entry.sv
cghn_tracker.sv

[files]
../rtl/cghn_pkg.sv
../rtl/cghn_trk_pkg.sv
../rtl/prim/cghn_fifo.sv
../rtl/prim/cghn_first_one.sv
../rtl/prim/cghn_first_one_prefix.sv
../rtl/prim/cghn_rr_arb.sv
../rtl/cghn_trk_pick.sv
../rtl/cghn_trk_stage.sv
../rtl/cghn_trk_admit.sv
../rtl/cghn_trk_entry.sv
../rtl/cghn_tracker.sv
cghn_tracker_props.sv
