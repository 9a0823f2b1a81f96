# pvh_proto at 4 agents: an upgrade with invalidations, an owner forwarded
# to, a PS waiter, a RESOLVE to two sharers, a recovery, stashes at the
# look-up and at RESOLVE, a refused hint and the RESOLVE after a drop are
# reached
# pvh_proto's own immediate assertions are read as well, without the
# SYNTHESIS define. a_reply_data checks a rule of the trackers that the
# harness leaves free, so it is removed here and checked in simulation.
[options]
mode cover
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
