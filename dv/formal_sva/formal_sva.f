dv/formal_sva/pvh_fifo_sva.sv
dv/formal_sva/pvh_axim_sva.sv
dv/formal_sva/pvh_req_in_sva.sv
dv/formal_sva/pvh_tt_sva.sv
dv/formal_sva/pvh_proto_sva.sv
dv/formal_sva/pvh_dcache_state_sva.sv
dv/formal_sva/pvh_dcache_decide_sva.sv
