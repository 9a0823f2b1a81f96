# pvh_tt at 4 trackers on two lines: a stash kept and one dropped up to
# the completion, a cancel and an I/O release while the stash reply is
# awaited are reached, so the stashing proofs are not vacuous
[options]
mode cover
depth 20
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL pvh_pkg.sv pvh_arb_rr.sv pvh_tt_pkg.sv pvh_tt_alloc.sv pvh_tt_pass.sv pvh_tt_done.sv pvh_tt_timeout.sv pvh_tt.sv fv_tt.sv --top fv_tt
prep -top fv_tt
chformal -cover -remove c:c_stash_* %n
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
