# pvh_req_in at 2 agents and 17 trackers: credits, one decision per request
# in order, granted resends never retried, grants only where owed,
# reservations and caps. The invariants named h_* tie the unit's counters
# and queues to the model, so k-induction closes. Depth 3 rather than 2,
# because a clocked assertion sees its expression a step late and the cap
# flags are not among the invariants.
[options]
mode prove
depth 3
timeout 560

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL pvh_pkg.sv pvh_arb_rr.sv pvh_fifo.sv pvh_req_in_src.sv pvh_req_in_pool.sv pvh_req_in_wait.sv pvh_req_in.sv fv_req_in.sv --top fv_req_in
prep -top fv_req_in
memory_map
opt_clean
setundef -undriven -anyseq

[files]
../rtl/pvh_pkg.sv
../rtl/common/pvh_arb_rr.sv
../rtl/common/pvh_fifo.sv
../rtl/pvh_req_in_src.sv
../rtl/pvh_req_in_pool.sv
../rtl/pvh_req_in_wait.sv
../rtl/pvh_req_in.sv
fv_req_in.sv
