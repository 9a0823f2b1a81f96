// Simulation form of the pvh_proto proof, bound into the top level where
// the table's decision is sampled on the clock. The assumption of the
// proof on the entries read is checked here as an assertion.
module pvh_proto_sva
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = FULL_AGENTS
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_valid,
    input pass_t      i_pass,
    input logic       i_hit,
    input dir_entry_t i_entry,
    input logic       i_entry_ue,
    input dir_entry_t o_entry,
    input logic       o_entry_we,
    input act_t       o_act
);

  localparam agent_vec_t ALL_AGENTS = agent_vec_t'((32'd1 << AGENTS) - 1);

  // Agents of the build that may hold the line by an entry
  function automatic agent_vec_t holders(dir_entry_t e);
    unique case (e.state)
      DIR_I:   return '0;
      DIR_S:   return e.sharers & ALL_AGENTS;
      DIR_P:   return (agent_vec_t'(1) << e.owner) & ALL_AGENTS;
      default: return (e.sharers | (agent_vec_t'(1) << e.owner)) & ALL_AGENTS;
    endcase
  endfunction

  agent_vec_t req_bit;
  logic       one_waiter;
  agent_vec_t giver;
  agent_vec_t old_holders;
  agent_vec_t new_holders;
  agent_vec_t reached;
  logic       lookup;
  logic       agent_op;
  logic       exclusive;

  assign req_bit = agent_vec_t'(1) << i_pass.src;
  assign one_waiter = (o_entry.sharers & (o_entry.sharers - 1'b1)) == '0;
  assign lookup = (i_pass.kind == PASS_LOOKUP);
  assign agent_op = (i_pass.op <= OP_ATOMIC);
  assign giver = agent_op ? req_bit : '0;
  assign old_holders = holders(i_entry);
  assign new_holders = holders(o_entry);
  assign reached = o_act.fwd_valid ? o_act.fwd_targets : '0;
  assign exclusive = o_act.valid &&
      ((o_act.send_valid && (o_act.send_op == DAT_DATA_E)) ||
       (o_act.rsp_valid && (o_act.rsp_op == RSP_UPG_ACK)) ||
       (o_act.fwd_valid && (o_act.fwd_op == FWD_GETX)));

  // Entries and passes the pipeline delivers
  a_entry_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && lookup && i_hit && !i_entry_ue && !i_entry.recover && (i_entry.state == DIR_P)
      |-> int'(i_entry.owner) < AGENTS);
  a_pass_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && agent_op |-> int'(i_pass.src) < AGENTS);
  a_pass_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !lookup |-> int'(i_pass.owner) < AGENTS);

  // Entries written
  a_p_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry_we && (o_entry.state == DIR_P) |-> (int'(o_entry.owner) < AGENTS) && (o_entry.sharers == '0));
  a_ps_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry_we && (o_entry.state == DIR_PS)
      |-> (int'(o_entry.owner) < AGENTS) && ((o_entry.sharers & ~ALL_AGENTS) == '0) &&
          one_waiter && ((o_entry.sharers & (agent_vec_t'(1) << o_entry.owner)) == '0));
  a_s_no_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry_we && (o_entry.state == DIR_S)
      |-> (o_entry.owner == '0) && (o_entry.sharers != '0) && ((o_entry.sharers & ~ALL_AGENTS) == '0));
  a_i_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry_we && (o_entry.state == DIR_I) |-> (o_entry.owner == '0) && (o_entry.sharers == '0));
  a_p_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry_we && (o_entry.state == DIR_P) |-> lookup && exclusive && (o_entry.owner == i_pass.src));

  // Never two writers
  a_grant_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exclusive |-> o_entry_we && (o_entry.state == DIR_P) && (o_entry.owner == i_pass.src));
  a_grant_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exclusive |-> (old_holders & ~req_bit & ~reached) == '0);
  a_grant_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exclusive && o_act.fwd_valid |-> (o_act.fwd_op == FWD_INV) || (o_act.fwd_op == FWD_GETX));

  // No copy dropped by a look-up
  a_no_lost_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry_we && lookup |-> (old_holders & ~new_holders & ~giver & ~reached) == '0);

endmodule

bind pvh_top pvh_proto_sva #(
    .AGENTS(AGENTS)
) u_proto_sva (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (proto_valid),
    .i_pass    (proto_pass),
    .i_hit     (proto_hit),
    .i_entry   (proto_entry_in),
    .i_entry_ue(proto_ue),
    .o_entry   (proto_entry_out),
    .o_entry_we(proto_we),
    .o_act     (proto_act)
);
