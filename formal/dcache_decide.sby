# pvh_dcache_decide at 4 agents and 16 sets: every tracker pass in D3 is
# served, parks or replays as the design document states, with the fill
# request, credit, park table, tag write and word write that go with it
[options]
mode prove
timeout 560

[engines]
abc pdr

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
