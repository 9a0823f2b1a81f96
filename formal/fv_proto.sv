// Formal harness of pvh_proto at 4 agents. The table holds no state, so
// one step covers every pass and every current entry.
module fv_proto
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = 4
) (
    input logic       i_valid,
    input pass_t      i_pass,
    input logic       i_hit,
    input dir_entry_t i_entry,
    input logic       i_entry_ue
);

  localparam agent_vec_t ALL_AGENTS = agent_vec_t'((32'd1 << AGENTS) - 1);

  dir_entry_t entry;
  logic       entry_we;
  act_t       act;

  pvh_proto #(
      .AGENTS(AGENTS)
  ) u_proto (
      .i_valid   (i_valid),
      .i_pass    (i_pass),
      .i_hit     (i_hit),
      .i_entry   (i_entry),
      .i_entry_ue(i_entry_ue),
      .o_entry   (entry),
      .o_entry_we(entry_we),
      .o_act     (act),
      .o_err     (),
      .o_err_cnt ()
  );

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
  assign one_waiter = (entry.sharers & (entry.sharers - 1'b1)) == '0;
  assign old_holders = holders(i_entry);
  assign new_holders = holders(entry);
  assign lookup = (i_pass.kind == PASS_LOOKUP);
  assign agent_op = (i_pass.op <= OP_ATOMIC);
  assign giver = agent_op ? req_bit : '0;

  // Agents a forward of this decision reaches
  assign reached = act.fwd_valid ? act.fwd_targets : '0;

  // The requester is granted the line exclusive: DATA_E from memory, an
  // upgrade acknowledgement, or the owner's data on FWD_GETX
  assign exclusive = act.valid &&
      ((act.send_valid && (act.send_op == DAT_DATA_E)) ||
       (act.rsp_valid && (act.rsp_op == RSP_UPG_ACK)) ||
       (act.fwd_valid && (act.fwd_op == FWD_GETX)));

  // ---------------------------------------------------------------------
  // Passes and entries the pipeline delivers
  // ---------------------------------------------------------------------
  // A correctable entry the table reads holds no owner beyond the build
  // (the properties below show every entry written keeps to this). An
  // uncorrectable one, a PS entry or one marked for recovery is free.
  always_comb begin
    if (i_valid && lookup && i_hit && !i_entry_ue && !i_entry.recover && (i_entry.state == DIR_P)) begin
      assume (int'(i_entry.owner) < AGENTS);
    end
    if (i_valid && agent_op) begin
      assume (int'(i_pass.src) < AGENTS);
    end
    if (i_valid && !lookup) begin
      assume (int'(i_pass.owner) < AGENTS);
    end
  end

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
  always_comb begin
    if (entry_we) begin
      // P: one owner inside the build, no sharer
      a_p_owner :
      assert (entry.state != DIR_P || ((int'(entry.owner) < AGENTS) && (entry.sharers == '0)));

      // PS: the owner and at most one waiting sharer, never the owner itself
      a_ps_waiter :
      assert (entry.state != DIR_PS ||
              ((int'(entry.owner) < AGENTS) && ((entry.sharers & ~ALL_AGENTS) == '0) &&
               one_waiter && ((entry.sharers & (agent_vec_t'(1) << entry.owner)) == '0)));

      // S: sharers and no owner; I: nobody
      a_s_no_owner :
      assert (entry.state != DIR_S ||
              ((entry.owner == '0) && (entry.sharers != '0) && ((entry.sharers & ~ALL_AGENTS) == '0)));
      a_i_empty : assert (entry.state != DIR_I || ((entry.owner == '0) && (entry.sharers == '0)));

      // A new owner only by a look-up that grants the requester the line
      // exclusive
      a_p_granted :
      assert (entry.state != DIR_P || (lookup && exclusive && (entry.owner == i_pass.src)));
    end

    // Never two writers: an exclusive grant records the requester as the
    // one owner, and every other holder is invalidated or forwarded to
    if (exclusive) begin
      a_grant_owner : assert (entry_we && (entry.state == DIR_P) && (entry.owner == i_pass.src));
      a_grant_alone : assert ((old_holders & ~req_bit & ~reached) == '0);
      a_grant_kind : assert (!act.fwd_valid || (act.fwd_op == FWD_INV) || (act.fwd_op == FWD_GETX));
    end

    // A look-up drops no copy silently: a holder missing from the new entry
    // is the requester giving the line up or is reached by a forward
    if (entry_we && lookup) begin
      a_no_lost_copy : assert ((old_holders & ~new_holders & ~giver & ~reached) == '0);
    end
  end

  // Decisions the proof covers
  always_comb begin
    c_upgrade :
    cover (exclusive && act.rsp_valid && (i_entry.state == DIR_S) && ($countones(reached) == 2));
    c_steal : cover (exclusive && act.fwd_valid && (act.fwd_op == FWD_GETX));
    c_waiter : cover (entry_we && (entry.state == DIR_PS) && (entry.sharers != '0));
    c_resolve :
    cover (entry_we && !lookup && (entry.state == DIR_S) && ($countones(entry.sharers) == 2));
    c_recover : cover (entry_we && lookup && entry.recover);
  end

endmodule
