# pvh_tt at 4 trackers on two lines: allocation and completion once each,
# nothing from the pipeline for a freed tracker, one tracker served per
# line in allocation order. The invariants named h_* tie the trackers,
# the free list and the pass candidate to the model, so k-induction closes.
[options]
mode prove
depth 2
timeout 560

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL pvh_pkg.sv pvh_arb_rr.sv pvh_tt_pkg.sv pvh_tt_alloc.sv pvh_tt_pass.sv pvh_tt_done.sv pvh_tt_timeout.sv pvh_tt.sv fv_tt.sv --top fv_tt
prep -top fv_tt
chformal -assert -remove c:*.a_head_offered c:*.a_done_*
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
