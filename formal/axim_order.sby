# pvh_axim at 2 trackers, 2 reads and 2 writes: same-address ordering and AW order
[options]
mode bmc
depth 15
timeout 560

[engines]
abc bmc3

[script]
read_slang -D FORMAL pvh_pkg.sv pvh_axim_first.sv pvh_axim_rd.sv pvh_axim_wr.sv pvh_axim.sv fv_axim.sv --top fv_axim -G TRACKERS=2 -G AXI_READS=2 -G AXI_WRITES=2
prep -top fv_axim
chformal -assert -remove c:a_raw c:a_waw c:a_war c:a_aw_order %u %u %u %n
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
