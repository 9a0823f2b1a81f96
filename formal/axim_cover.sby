# pvh_axim at 4 trackers, 4 reads and 4 writes: the scenarios the bounded
# proofs rely on are reached within their depth
[options]
mode cover
depth 13
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL pvh_pkg.sv pvh_axim_first.sv pvh_axim_rd.sv pvh_axim_wr.sv pvh_axim.sv fv_axim.sv --top fv_axim 
prep -top fv_axim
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
