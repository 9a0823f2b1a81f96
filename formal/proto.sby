# pvh_proto at 4 agents: single owner in P, the waiter in PS, no owner in
# S, one writer per grant or stash, no copy dropped and a stash hint that
# changes nothing but its own fields, for every pass and entry.
# The table holds no state, so the one-step proof covers every input.
[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL pvh_pkg.sv pvh_proto.sv fv_proto.sv --top fv_proto
prep -top fv_proto
opt_clean
setundef -undriven -anyseq

[files]
../rtl/pvh_pkg.sv
../rtl/pvh_proto.sv
fv_proto.sv
