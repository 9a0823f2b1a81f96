# pvh_proto at 4 agents: an upgrade with invalidations, an owner forwarded
# to, a PS waiter, a RESOLVE to two sharers, a recovery, stashes at the
# look-up and at RESOLVE, a refused hint and the RESOLVE after a drop are
# reached
[options]
mode cover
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
