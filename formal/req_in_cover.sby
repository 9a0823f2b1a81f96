# pvh_req_in at 2 agents and 17 trackers: retries, grants, granted resends,
# full reservations and both caps are reached, so the proof is not vacuous
[options]
mode cover
depth 20
timeout 300

[engines]
smtbmc yices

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
