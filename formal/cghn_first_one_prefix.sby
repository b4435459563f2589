# ============================================================================
# cghn_first_one_prefix.sby : prefix pick equality proof
# ============================================================================

# Sizes 24, 64, 128 and 384 are those of the snoop engine's expiring-entry
# pick at the min, mid, default and max builds.

[tasks]
n1
n2
n3
n7
n24
n64
n128
n384

[options]
mode prove

[engines]
abc pdr

[script]
n1:           read_slang -G N=1                 --top cghn_first_one_prefix cghn_first_one.sv cghn_first_one_prefix.sv cghn_first_one_prefix_props.sv
n2:           read_slang -G N=2                 --top cghn_first_one_prefix cghn_first_one.sv cghn_first_one_prefix.sv cghn_first_one_prefix_props.sv
n3:           read_slang -G N=3                 --top cghn_first_one_prefix cghn_first_one.sv cghn_first_one_prefix.sv cghn_first_one_prefix_props.sv
n7:           read_slang -G N=7                 --top cghn_first_one_prefix cghn_first_one.sv cghn_first_one_prefix.sv cghn_first_one_prefix_props.sv
n24:          read_slang -G N=24                --top cghn_first_one_prefix cghn_first_one.sv cghn_first_one_prefix.sv cghn_first_one_prefix_props.sv
n64:          read_slang -G N=64                --top cghn_first_one_prefix cghn_first_one.sv cghn_first_one_prefix.sv cghn_first_one_prefix_props.sv
n128:         read_slang -G N=128               --top cghn_first_one_prefix cghn_first_one.sv cghn_first_one_prefix.sv cghn_first_one_prefix_props.sv
n384:         read_slang -G N=384               --top cghn_first_one_prefix cghn_first_one.sv cghn_first_one_prefix.sv cghn_first_one_prefix_props.sv
prep

[files]
../rtl/prim/cghn_first_one.sv
../rtl/prim/cghn_first_one_prefix.sv
cghn_first_one_prefix_props.sv
