// Formal harness of pvh_proto at 4 agents. The table holds no state, so
// one step covers every pass and every current entry. A second copy sees
// the same pass without its stash hint, so that the hint's effect can be
// compared against the decision it changes.
module fv_proto
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = 4
) (
    input logic       i_valid,
    input pass_t      i_pass,
    input logic       i_hit,
    input dir_entry_t i_entry,
    input logic       i_entry_ue,
    input logic       i_stash_en,
    input agent_vec_t i_stash_mask
);

  localparam agent_vec_t ALL_AGENTS = agent_vec_t'((64'd1 << AGENTS) - 1);

  dir_entry_t entry;
  logic       entry_we;
  act_t       act;

  pvh_proto #(
      .AGENTS(AGENTS)
  ) u_proto (
      .i_valid     (i_valid),
      .i_pass      (i_pass),
      .i_hit       (i_hit),
      .i_entry     (i_entry),
      .i_entry_ue  (i_entry_ue),
      .i_stash_en  (i_stash_en),
      .i_stash_mask(i_stash_mask),
      .o_entry     (entry),
      .o_entry_we  (entry_we),
      .o_act       (act),
      .o_err       (),
      .o_err_cnt   ()
  );

  // The same pass without a hint
  pass_t      plain_pass;
  dir_entry_t plain_entry;
  logic       plain_we;
  act_t       plain_act;

  always_comb begin
    plain_pass = i_pass;
    plain_pass.hint = '0;
  end

  pvh_proto #(
      .AGENTS(AGENTS)
  ) u_plain (
      .i_valid     (i_valid),
      .i_pass      (plain_pass),
      .i_hit       (i_hit),
      .i_entry     (i_entry),
      .i_entry_ue  (i_entry_ue),
      .i_stash_en  (i_stash_en),
      .i_stash_mask(i_stash_mask),
      .o_entry     (plain_entry),
      .o_entry_we  (plain_we),
      .o_act       (plain_act),
      .o_err       (),
      .o_err_cnt   ()
  );

  // Agents of the build that may hold the line by an entry
  function automatic agent_vec_t holders(dir_entry_t e);
    unique case (e.state)
      DIR_I:   return '0;
      DIR_S:   return agent_vec_t'(e.sharers) & ALL_AGENTS;
      DIR_P:   return (agent_vec_t'(1) << e.owner) & ALL_AGENTS;
      default: return (agent_vec_t'(e.sharers) | (agent_vec_t'(1) << e.owner)) & ALL_AGENTS;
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
  logic       io_write;
  logic       stash_ok;
  logic       stash_grant;
  logic       stash_drop;
  dir_entry_t plain_result;
  act_t       act_but_refusal;
  act_t       act_but_stash;

  assign req_bit = agent_vec_t'(1) << i_pass.src;
  assign one_waiter = (entry.sharers & (entry.sharers - 1'b1)) == '0;
  assign old_holders = holders(i_entry);
  assign new_holders = holders(entry);
  assign lookup = (i_pass.kind == PASS_LOOKUP);
  assign agent_op = (i_pass.op <= OP_ATOMIC);
  assign giver = agent_op ? req_bit : '0;

  // Agents a forward of this decision reaches
  assign reached = act.fwd_valid ? act.fwd_targets : '0;

  // Stashing: the registers take the hint, the decision sends DATA_STASH,
  // or the pass is the RESOLVE after a drop
  assign io_write = (i_pass.op == OP_IO_WR_FULL) || (i_pass.op == OP_IO_WR_PART);
  assign stash_ok = i_stash_en && (int'(i_pass.hint.target) < AGENTS) &&
      i_stash_mask[agent_t'(i_pass.hint.target)];
  assign stash_grant = act.valid && act.send_valid && (act.send_op == DAT_DATA_STASH);
  assign stash_drop = i_valid && !lookup && (i_pass.kind == PASS_RESOLVE) && io_write &&
      (i_pass.reply == RSP_STASH_DROPPED);
  assign plain_result = plain_we ? plain_entry : i_entry;

  // The decision with the fields a taken hint may change set as without it
  always_comb begin
    act_but_refusal = act;
    act_but_refusal.stash_refused = 1'b0;
    act_but_stash = act_but_refusal;
    act_but_stash.need.stash = 1'b0;
    act_but_stash.send_valid = plain_act.send_valid;
    act_but_stash.send_op = plain_act.send_op;
    act_but_stash.send_acks = plain_act.send_acks;
    act_but_stash.stash_target = '0;
    act_but_stash.mem_rd = plain_act.mem_rd;
    act_but_stash.stash_read = 1'b0;
  end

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
      // exclusive, or by a stash to its target
      a_p_granted :
      assert (entry.state != DIR_P || (lookup && exclusive && (entry.owner == i_pass.src)) ||
              (stash_grant && (entry.owner == act.stash_target)));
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

    // A stash makes the target the one owner: only at the final pass of an
    // I/O write whose hint the registers take, where the same pass without
    // the hint would leave the line in I with no copy anywhere. A look-up
    // finds no holder, and a RESOLVE follows the last INV_ACK or recall
    // reply. Memory is written exactly as without the hint, and no other
    // send job or memory read is displaced.
    if (stash_grant) begin
      a_stash_owner :
      assert (entry_we && (entry.state == DIR_P) && (entry.owner == act.stash_target) &&
              (act.stash_target == agent_t'(i_pass.hint.target)) && act.need.stash);
      a_stash_taken : assert (io_write && i_pass.hint.stash && stash_ok && !act.stash_refused);
      a_stash_alone :
      assert (!exclusive && !act.fwd_valid && (plain_result.state == DIR_I) &&
              (!lookup || (old_holders == '0)) && !stash_drop);
      a_stash_memory :
      assert ((act.wr_cond == plain_act.wr_cond) && (act.need.mem_wr == plain_act.need.mem_wr) &&
              !plain_act.send_valid && !plain_act.mem_rd);
      a_stash_rest : assert (act_but_stash == plain_act);
    end
    if (act.valid && act.stash_read) begin
      a_stash_read : assert (stash_grant && act.mem_rd && (i_pass.op == OP_IO_WR_PART));
    end

    // Otherwise a hint changes nothing, and a refused one is only counted
    if (i_valid && !stash_grant) begin
      a_hint_inert :
      assert ((entry_we == plain_we) && (!entry_we || (entry == plain_entry)) &&
              (act_but_refusal == plain_act) && !act.need.stash && !act.stash_read);
    end
    if (act.valid && act.stash_refused) begin
      a_refused : assert (io_write && i_pass.hint.stash && !stash_ok);
    end

    // The RESOLVE after a drop writes I and asks for nothing
    if (stash_drop) begin
      a_drop_to_i :
      assert (entry_we && (entry.state == DIR_I) && (entry.owner == '0) && (entry.sharers == '0) &&
              act.valid && !act.error && !act.fwd_valid && !act.rsp_valid && !act.send_valid &&
              !act.mem_rd && (act.wr_cond == WR_NONE) && (act.need == '0) && !act.stash_refused);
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
    c_stash_lookup : cover (stash_grant && lookup && act.stash_read);
    c_stash_recall :
    cover (stash_grant && !lookup && (i_pass.reply == RSP_RECALL_DATA) &&
           (i_pass.op == OP_IO_WR_PART) && (act.wr_cond == WR_FULL));
    c_stash_acks : cover (stash_grant && !lookup && act.stash_read && !act.need.mem_wr);
    c_stash_refused : cover (act.valid && act.stash_refused && !lookup && i_stash_en);
    c_stash_drop : cover (stash_drop && entry_we);
  end

endmodule
