# ============================================================================
# cghn_dbuf.sby : data buffer bank grant proof
# ============================================================================

[tasks]
clusters2
clusters3

[options]
mode prove

[engines]
abc pdr

[script]
clusters2: read_slang -DCGHN_N_CLUSTERS=2 -DCGHN_SF_SETS=256 -DCGHN_SF_WAYS=4 -DCGHN_TRK_DEPTH=16 --top cghn_dbuf -f files.f cghn_dbuf_props.sv
clusters3: read_slang -DCGHN_N_CLUSTERS=3 -DCGHN_SF_SETS=256 -DCGHN_SF_WAYS=4 -DCGHN_TRK_DEPTH=16 --top cghn_dbuf -f files.f cghn_dbuf_props.sv
prep

[file files.f]
cghn_pkg.sv
cghn_first_one.sv
cghn_first_one_prefix.sv
cghn_rr_arb.sv
fakeregfile_64x64.sv
cghn_ram_1r1w.sv
cghn_dbuf_bank.sv
cghn_dbuf.sv

[files]
../rtl/cghn_pkg.sv
../rtl/prim/cghn_first_one.sv
../rtl/prim/cghn_first_one_prefix.sv
../rtl/prim/cghn_rr_arb.sv
../rtl/macro/fakeregfile_64x64.sv
../rtl/prim/cghn_ram_1r1w.sv
../rtl/cghn_dbuf_bank.sv
../rtl/cghn_dbuf.sv
cghn_dbuf_props.sv
