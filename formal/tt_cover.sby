# pvh_tt at 4 trackers on two lines: chained trackers served, killed
# passes and reused trackers are reached, so the proofs are not vacuous
# (the stashing cases are in tt_stash_cover)
[options]
mode cover
depth 16
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL pvh_pkg.sv pvh_arb_rr.sv pvh_tt_pkg.sv pvh_tt_alloc.sv pvh_tt_pass.sv pvh_tt_done.sv pvh_tt_timeout.sv pvh_tt.sv fv_tt.sv --top fv_tt
prep -top fv_tt
chformal -cover -remove c:c_stash_*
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
