# ============================================================================
# cghn_rr_arb.sby : arbiter one-hot grant and fairness proof
# ============================================================================

[tasks]
n2
n3
n8

[options]
mode prove

[engines]
abc pdr

[script]
n2:           read_slang -G N=2                 --top cghn_rr_arb cghn_first_one.sv cghn_rr_arb.sv cghn_rr_arb_props.sv
n3:           read_slang -G N=3                 --top cghn_rr_arb cghn_first_one.sv cghn_rr_arb.sv cghn_rr_arb_props.sv
n8:           read_slang -G N=8                 --top cghn_rr_arb cghn_first_one.sv cghn_rr_arb.sv cghn_rr_arb_props.sv
prep

[files]
../rtl/prim/cghn_first_one.sv
../rtl/prim/cghn_rr_arb.sv
cghn_rr_arb_props.sv
