# pvh_axim at 4 trackers, 4 reads and 4 writes: IDs, reads and writes in flight, routing
[options]
mode bmc
depth 13
timeout 560

[engines]
abc bmc3

[script]
read_slang -D FORMAL pvh_pkg.sv pvh_axim_first.sv pvh_axim_rd.sv pvh_axim_wr.sv pvh_axim.sv fv_axim.sv --top fv_axim 
prep -top fv_axim
chformal -assert -remove c:a_raw c:a_waw c:a_war c:a_aw_order %u %u %u
memory_map
opt_clean
setundef -undriven -anyseq

[files]
../rtl/pvh_pkg.sv
../rtl/pvh_axim_first.sv
../rtl/pvh_axim_rd.sv
../rtl/pvh_axim_wr.sv
../rtl/pvh_axim.sv
fv_axim.sv
