# ============================================================================
# cghn_fifo.sby : FIFO order, loss and duplication proof
# ============================================================================

[tasks]
depth1
depth3
depth4
free4

[options]
mode prove

[engines]
abc pdr

[script]
depth1:       read_slang -G DEPTH=1  -G WIDTH=4 --top cghn_fifo   cghn_fifo.sv   cghn_fifo_props.sv
depth3:       read_slang -G DEPTH=3  -G WIDTH=4 --top cghn_fifo   cghn_fifo.sv   cghn_fifo_props.sv
depth4:       read_slang -G DEPTH=4  -G WIDTH=4 --top cghn_fifo   cghn_fifo.sv   cghn_fifo_props.sv
free4:        read_slang -G DEPTH=4  -G WIDTH=4 -G WRITE_FREE=1 --top cghn_fifo   cghn_fifo.sv   cghn_fifo_props.sv
prep

[files]
../rtl/prim/cghn_fifo.sv
cghn_fifo_props.sv
