# ============================================================================
# cghn_mem.sby : memory port ordering and hazard check
# ============================================================================

# Bounded from reset, with the depths that fit the run time. Twelve cycles
# take a write from acceptance through AW, both W beats and BRESP.

[tasks]
reads
writes

[options]
mode bmc
reads:  depth 9
writes: depth 12

[engines]
abc bmc3

[script]
reads:  read_slang -DCGHN_FORMAL_READS_ONLY  -DCGHN_N_CLUSTERS=2 -DCGHN_SF_SETS=256 -DCGHN_SF_WAYS=4 -DCGHN_TRK_DEPTH=16 --top cghn_mem -f files.f cghn_mem_props.sv
writes: read_slang -DCGHN_FORMAL_WRITES_ONLY -DCGHN_N_CLUSTERS=2 -DCGHN_SF_SETS=256 -DCGHN_SF_WAYS=4 -DCGHN_TRK_DEPTH=16 --top cghn_mem -f files.f cghn_mem_props.sv
prep -top cghn_mem
delete -output cghn_mem/o:*
opt_clean

[file files.f]
cghn_pkg.sv
cghn_fifo.sv
cghn_first_one.sv
cghn_first_one_prefix.sv
cghn_rr_arb.sv
fakeregfile_64x64.sv
cghn_ram_1r1w.sv
cghn_mem_match.sv
cghn_mem_wtab.sv
cghn_mem_ar.sv
cghn_mem_r.sv
cghn_mem_w.sv
cghn_mem_b.sv
cghn_mem_flush.sv
cghn_mem.sv

[files]
../rtl/cghn_pkg.sv
../rtl/prim/cghn_fifo.sv
../rtl/prim/cghn_first_one.sv
../rtl/prim/cghn_first_one_prefix.sv
../rtl/prim/cghn_rr_arb.sv
../rtl/macro/fakeregfile_64x64.sv
../rtl/prim/cghn_ram_1r1w.sv
../rtl/cghn_mem_match.sv
../rtl/cghn_mem_wtab.sv
../rtl/cghn_mem_ar.sv
../rtl/cghn_mem_r.sv
../rtl/cghn_mem_w.sv
../rtl/cghn_mem_b.sv
../rtl/cghn_mem_flush.sv
../rtl/cghn_mem.sv
cghn_mem_props.sv
