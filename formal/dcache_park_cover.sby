# pvh_dcache_state at 2 trackers and 16 sets: an install that wakes a
# parked tracker, a protection release and a way-free wake-up are reached
[options]
mode cover
depth 12
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL pvh_pkg.sv pvh_dcache_state.sv fv_dcache_state.sv --top fv_dcache_state
prep -top fv_dcache_state
memory_map
opt_clean
setundef -undriven -anyseq

[files]
../rtl/pvh_pkg.sv
../rtl/pvh_dcache_state.sv
fv_dcache_state.sv
