# ============================================================================
# cghn_slc_mem.sby : slice memory port order and delivery check
# ============================================================================

# Bounded from reset at a build below the min one (16 sets, 2 ways, 4
# tracker entries), reads to a depth of nine cycles and writes to ten. A
# write takes them from its result through AW, both W beats and B to the
# freed entry. The table, the park and the write-back slots keep their
# fixed sizes.

[tasks]
reads
writes

[options]
mode bmc
reads:  depth 9
writes: depth 10

[engines]
abc bmc3

[script]
reads:  read_slang -DCGHN_FORMAL_READS_ONLY  -DCGHN_SLC_SETS=16 -DCGHN_SLC_WAYS=2 -DCGHN_SLC_TRK_DEPTH=4 -DCGHN_SLC_PARTITIONS=2 --top cghn_slc_mem -f files.f cghn_slc_mem_props.sv
writes: read_slang -DCGHN_FORMAL_WRITES_ONLY -DCGHN_SLC_SETS=16 -DCGHN_SLC_WAYS=2 -DCGHN_SLC_TRK_DEPTH=4 -DCGHN_SLC_PARTITIONS=2 --top cghn_slc_mem -f files.f cghn_slc_mem_props.sv
prep -top cghn_slc_mem
delete -output cghn_slc_mem/o:*
opt_clean

[file files.f]
cghn_slc_pkg.sv
cghn_fifo.sv
cghn_first_one.sv
cghn_first_one_prefix.sv
cghn_rr_arb.sv
cghn_slc_mem_ar.sv
cghn_slc_mem_owt.sv
cghn_slc_mem_r.sv
cghn_slc_mem_w.sv
cghn_slc_mem.sv

[files]
../rtl/slc/cghn_slc_pkg.sv
../rtl/prim/cghn_fifo.sv
../rtl/prim/cghn_first_one.sv
../rtl/prim/cghn_first_one_prefix.sv
../rtl/prim/cghn_rr_arb.sv
../rtl/slc/cghn_slc_mem_ar.sv
../rtl/slc/cghn_slc_mem_owt.sv
../rtl/slc/cghn_slc_mem_r.sv
../rtl/slc/cghn_slc_mem_w.sv
../rtl/slc/cghn_slc_mem.sv
../rtl/slc/assert/cghn_slc_mem_shadow_owt.svh
../rtl/slc/assert/cghn_slc_mem_shadow_read.svh
../rtl/slc/assert/cghn_slc_mem_shadow_order.svh
cghn_slc_mem_props.sv
