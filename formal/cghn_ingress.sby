# ============================================================================
# cghn_ingress.sby : ingress ID, refusal and credit proof
# ============================================================================

[tasks]
clusters2

[options]
mode prove

[engines]
abc pdr

[script]
clusters2: read_slang -DCGHN_N_CLUSTERS=2 -DCGHN_SF_SETS=256 -DCGHN_SF_WAYS=4 -DCGHN_TRK_DEPTH=16 --top cghn_ingress -f files.f cghn_ing_req_props.sv cghn_ingress_props.sv
prep

[file files.f]
cghn_pkg.sv
cghn_fifo.sv
cghn_credit.sv
cghn_first_one.sv
cghn_first_one_prefix.sv
cghn_rr_arb.sv
cghn_ing_credit.sv
cghn_ing_idtable.sv
cghn_ing_req.sv
cghn_ing_srsp.sv
cghn_ing_wdat_track.sv
cghn_ing_wdat.sv
cghn_ing_err.sv
cghn_ing_synd.sv
cghn_ingress.sv

[files]
../rtl/cghn_pkg.sv
../rtl/prim/cghn_fifo.sv
../rtl/prim/cghn_credit.sv
../rtl/prim/cghn_first_one.sv
../rtl/prim/cghn_first_one_prefix.sv
../rtl/prim/cghn_rr_arb.sv
../rtl/cghn_ing_credit.sv
../rtl/cghn_ing_idtable.sv
../rtl/cghn_ing_req.sv
../rtl/cghn_ing_srsp.sv
../rtl/cghn_ing_wdat_track.sv
../rtl/cghn_ing_wdat.sv
../rtl/cghn_ing_err.sv
../rtl/cghn_ing_synd.sv
../rtl/cghn_ingress.sv
cghn_ing_req_props.sv
cghn_ingress_props.sv
