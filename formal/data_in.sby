# pvh_data_in at 4 slots: the port holds keep every memory and DATA in queue
# within its depth for any pops
[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D FORMAL pvh_pkg.sv pvh_fifo.sv pvh_data_in.sv fv_data_in.sv --top fv_data_in
prep -top fv_data_in
memory_map
opt_clean
setundef -undriven -anyseq

[files]
../rtl/pvh_pkg.sv
../rtl/common/pvh_fifo.sv
../rtl/pvh_data_in.sv
fv_data_in.sv
