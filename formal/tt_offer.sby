# pvh_tt at 4 trackers on two lines: a tracker at the head of its line is
# offered to D0 within TRACKERS * 8 + 3 cycles in which D0 is ready
[options]
mode bmc
depth 48
timeout 560

[engines]
abc bmc3

[script]
read_slang -D FORMAL pvh_pkg.sv pvh_arb_rr.sv pvh_tt_pkg.sv pvh_tt_alloc.sv pvh_tt_pass.sv pvh_tt_done.sv pvh_tt_timeout.sv pvh_tt.sv fv_tt.sv --top fv_tt
prep -top fv_tt
chformal -assert -remove c:*.a_head_offered %n
memory_map
opt_clean
setundef -undriven -anyseq

[files]
../rtl/pvh_pkg.sv
../rtl/common/pvh_arb_rr.sv
../rtl/pvh_tt_pkg.sv
../rtl/pvh_tt_alloc.sv
../rtl/pvh_tt_pass.sv
../rtl/pvh_tt_done.sv
../rtl/pvh_tt_timeout.sv
../rtl/pvh_tt.sv
fv_tt.sv
