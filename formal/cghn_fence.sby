# ============================================================================
# cghn_fence.sby : coherency handshake and fence proof
# ============================================================================

[tasks]
clusters2
clusters3

[options]
mode prove

[engines]
abc pdr

[script]
clusters2: read_slang -DCGHN_N_CLUSTERS=2 -DCGHN_SF_SETS=256 -DCGHN_SF_WAYS=4 -DCGHN_TRK_DEPTH=16 --top cghn_fence -f files.f cghn_fence_props.sv
clusters3: read_slang -DCGHN_N_CLUSTERS=3 -DCGHN_SF_SETS=256 -DCGHN_SF_WAYS=4 -DCGHN_TRK_DEPTH=16 --top cghn_fence -f files.f cghn_fence_props.sv
prep

[file files.f]
cghn_pkg.sv
cghn_fifo.sv
cghn_first_one.sv
cghn_first_one_prefix.sv
cghn_rr_arb.sv
cghn_fen_coh.sv
cghn_fen_walk.sv
cghn_fen_tick.sv
cghn_fen_synd.sv
cghn_fence.sv

[files]
../rtl/cghn_pkg.sv
../rtl/prim/cghn_fifo.sv
../rtl/prim/cghn_first_one.sv
../rtl/prim/cghn_first_one_prefix.sv
../rtl/prim/cghn_rr_arb.sv
../rtl/cghn_fen_coh.sv
../rtl/cghn_fen_walk.sv
../rtl/cghn_fen_tick.sv
../rtl/cghn_fen_synd.sv
../rtl/cghn_fence.sv
cghn_fence_props.sv
