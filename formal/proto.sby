# pvh_proto at 4 agents: single owner in P, the waiter in PS, no owner in
# S, one writer per grant or stash, no copy dropped and a stash hint that
# changes nothing but its own fields, for every pass and entry.
# The table holds no state, so the one-step proof covers every input.
# pvh_proto's own immediate assertions are read as well, without the
# SYNTHESIS define. a_reply_data checks a rule of the trackers that the
# harness leaves free, so it is removed here and checked in simulation.
[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D FORMAL pvh_pkg.sv pvh_proto.sv fv_proto.sv --top fv_proto
prep -top fv_proto
chformal -assert -remove c:*.a_reply_data
opt_clean
setundef -undriven -anyseq

[files]
../rtl/pvh_pkg.sv
../rtl/pvh_proto.sv
fv_proto.sv
