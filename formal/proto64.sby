# pvh_proto at 64 agents with the coarse sharer vector: entries written,
# one writer per grant, directory coverage by the owner and the marked
# groups, an atomic's INV to its own requester, data for every UPGRADE in
# S, the requester's group as the PS waiter and in its RESOLVE.
# The table holds no state, so the one-step proof covers every input.
# pvh_proto's own immediate assertions are read as well, without the
# SYNTHESIS define, less a_reply_data as in the 16-agent run.
[options]
mode prove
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
