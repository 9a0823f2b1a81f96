# pvh_dcache_state at 2 trackers and 16 sets: a pass parks only on a fill
# not yet announced, every install is announced, the way a tracker is
# parked on stays pending or protected, and a way that stops being busy
# marks its set for a way-free wake-up that only the wake-up clears
[options]
mode prove
timeout 560

[engines]
abc pdr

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
