# ============================================================================
# cghn_rr_arb.sby : arbiter one-hot grant and fairness proof
# ============================================================================

# Arbiters over 16 requesters take the prefix pick, so 16 and 17 sit on
# either side of the switch. Size 24 is the snoop port's pick at the min
# build. Larger sizes run past the time limit of the proofs.

[tasks]
n2
n3
n8
n16
n17
n24

[options]
mode prove

[engines]
abc pdr

[script]
n2:           read_slang -G N=2                 --top cghn_rr_arb cghn_first_one.sv cghn_first_one_prefix.sv cghn_rr_arb.sv cghn_rr_arb_props.sv
n3:           read_slang -G N=3                 --top cghn_rr_arb cghn_first_one.sv cghn_first_one_prefix.sv cghn_rr_arb.sv cghn_rr_arb_props.sv
n8:           read_slang -G N=8                 --top cghn_rr_arb cghn_first_one.sv cghn_first_one_prefix.sv cghn_rr_arb.sv cghn_rr_arb_props.sv
n16:          read_slang -G N=16                --top cghn_rr_arb cghn_first_one.sv cghn_first_one_prefix.sv cghn_rr_arb.sv cghn_rr_arb_props.sv
n17:          read_slang -G N=17                --top cghn_rr_arb cghn_first_one.sv cghn_first_one_prefix.sv cghn_rr_arb.sv cghn_rr_arb_props.sv
n24:          read_slang -G N=24                --top cghn_rr_arb cghn_first_one.sv cghn_first_one_prefix.sv cghn_rr_arb.sv cghn_rr_arb_props.sv
prep

[files]
../rtl/prim/cghn_first_one.sv
../rtl/prim/cghn_first_one_prefix.sv
../rtl/prim/cghn_rr_arb.sv
cghn_rr_arb_props.sv
