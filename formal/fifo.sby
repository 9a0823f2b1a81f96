# pvh_fifo at depths 1, 3 and 4, and 1 and 4 with the registered head: count,
# order, nothing lost or duplicated
[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D FORMAL pvh_fifo.sv fv_fifo.sv --top fv_fifo
prep -top fv_fifo
memory_map
opt_clean
setundef -undriven -anyseq

[files]
../rtl/common/pvh_fifo.sv
fv_fifo.sv
