# pvh_dcache_decide at 4 agents and 16 sets: a served hit that writes its
# word, a dirty allocation, each park reason and each replay of the re-check
# are reached
[options]
mode cover
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL pvh_pkg.sv pvh_secded_pkg.sv pvh_secded_enc.sv pvh_dcache_decide.sv fv_dcache_decide.sv --top fv_dcache_decide
prep -top fv_dcache_decide
memory_map
opt_clean
setundef -undriven -anyseq

[files]
../rtl/pvh_pkg.sv
../rtl/common/pvh_secded_pkg.sv
../rtl/common/pvh_secded_enc.sv
../rtl/pvh_dcache_decide.sv
fv_dcache_decide.sv
