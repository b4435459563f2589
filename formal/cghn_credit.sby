# ============================================================================
# cghn_credit.sby : credit counter range proof
# ============================================================================

[tasks]
max4
max15

[options]
mode prove

[engines]
abc pdr

[script]
max4:         read_slang -G MAX=4               --top cghn_credit cghn_credit.sv cghn_credit_props.sv
max15:        read_slang -G MAX=15              --top cghn_credit cghn_credit.sv cghn_credit_props.sv
prep

[files]
../rtl/prim/cghn_credit.sv
cghn_credit_props.sv
