# pvh_proto at 64 agents: an atomic that invalidates its own requester, an
# UPGRADE whose group lost it and one to all 16 groups, an owner forwarded
# to, a PS waiter, both RESOLVE outcomes of a read and one of an I/O read,
# a read that keeps other copies and a stash are reached
[options]
mode cover
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D FORMAL pvh_pkg.sv pvh_proto.sv fv_proto64.sv --top fv_proto64
prep -top fv_proto64
chformal -assert -remove c:*.a_reply_data
opt_clean
setundef -undriven -anyseq

[files]
../rtl/pvh_pkg.sv
../rtl/pvh_proto.sv
fv_proto64.sv
