// Formal harness of pvh_proto at 64 agents, where each sharer bit stands
// for a group of four agents. The table holds no state, so one step covers
// every pass and every current entry. The groups are expanded here by the
// harness's own loop, never by the package's functions.
module fv_proto64
  import pvh_pkg::*;
(
    input logic       i_valid,
    input pass_t      i_pass,
    input logic       i_hit,
    input dir_entry_t i_entry,
    input logic       i_entry_ue,
    input logic       i_stash_en,
    input agent_vec_t i_stash_mask
);

  // Every 6-bit agent id is inside the build, so no input needs an
  // assumption
  localparam int unsigned AGENTS = AGENTS_MAX;
  localparam int unsigned GROUP_SIZE = 4;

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

  // Group helpers
  function automatic agent_vec_t members(sharer_vec_t groups);
    agent_vec_t agents;
    agents = '0;
    for (int unsigned group = 0; group < AGENTS / GROUP_SIZE; group++) begin
      for (int unsigned member = 0; member < GROUP_SIZE; member++) begin
        agents[group*GROUP_SIZE+member] = groups[group];
      end
    end
    return agents;
  endfunction

  function automatic sharer_vec_t group_of(agent_t agent);
    return sharer_vec_t'(1) << (agent >> 2);
  endfunction

  function automatic agent_vec_t holders(dir_entry_t e);
    unique case (e.state)
      DIR_I:   return '0;
      DIR_S:   return members(e.sharers);
      DIR_P:   return agent_vec_t'(1) << e.owner;
      default: return members(e.sharers) | (agent_vec_t'(1) << e.owner);
    endcase
  endfunction

  function automatic ack_cnt_t count(agent_vec_t agents);
    ack_cnt_t total;
    total = '0;
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      total = total + ACK_W'(agents[agent]);
    end
    return total;
  endfunction

  agent_vec_t  req_bit;
  agent_vec_t  owner_bit;
  logic        lookup;
  logic        resolve;
  logic        read_op;
  logic        owner_reply;
  logic        owner_keeps;
  logic        settled;
  logic        in_s;
  logic        in_p;
  logic        exclusive;
  logic        stash_grant;
  agent_vec_t  old_holders;
  agent_vec_t  result_holders;
  agent_vec_t  reached;
  agent_vec_t  removed;
  agent_vec_t  giver;
  agent_vec_t  new_copies;
  agent_vec_t  kept_copies;
  agent_vec_t  others;
  agent_vec_t  entry_holders;
  agent_vec_t  resolve_copies;
  sharer_vec_t req_group;
  sharer_vec_t replier_group;
  ack_cnt_t    others_count;
  ack_cnt_t    holders_count;
  dir_entry_t  result;

  assign req_bit = agent_vec_t'(1) << i_pass.src;
  assign owner_bit = agent_vec_t'(1) << i_entry.owner;
  assign lookup = (i_pass.kind == PASS_LOOKUP);
  assign resolve = (i_pass.kind == PASS_RESOLVE);
  assign read_op = (i_pass.op == OP_GETS) || (i_pass.op == OP_GET_INSTR);
  assign owner_reply = (i_pass.reply == RSP_ACCEPTS) || (i_pass.reply == RSP_PUTS) ||
      (i_pass.reply == RSP_EJECT) || (i_pass.reply == RSP_PUTX);
  assign owner_keeps = (i_pass.reply == RSP_ACCEPTS) || (i_pass.reply == RSP_PUTS);

  // A look-up of a correctable entry that the table decides from
  assign settled = i_valid && lookup && i_hit && !i_entry_ue && !i_entry.recover &&
      !i_pass.bad_addr;
  assign in_s = settled && (i_entry.state == DIR_S);
  assign in_p = settled && (i_entry.state == DIR_P);

  assign exclusive = act.valid &&
      ((act.send_valid && (act.send_op == DAT_DATA_E)) ||
       (act.rsp_valid && (act.rsp_op == RSP_UPG_ACK)) ||
       (act.fwd_valid && (act.fwd_op == FWD_GETX)));
  assign stash_grant = act.valid && act.send_valid && (act.send_op == DAT_DATA_STASH);

  // Copies before and after the decision
  assign old_holders = holders(i_entry);
  assign result = entry_we ? entry : i_entry;
  assign result_holders = holders(result);
  assign reached = act.fwd_valid ? act.fwd_targets : '0;
  assign removed = (act.fwd_valid && ((act.fwd_op == FWD_INV) || (act.fwd_op == FWD_GETX) ||
                                      (act.fwd_op == FWD_RECALL))) ? act.fwd_targets : '0;
  assign giver = ((i_pass.op == OP_PUTX) || (i_pass.op == OP_EJECT)) ? req_bit : '0;
  assign kept_copies = old_holders & ~removed & ~giver;

  // Copies the decision hands out: data or an upgrade to the requester,
  // straight or through the owner, and a stash to its target
  always_comb begin
    new_copies = '0;
    if (act.valid && (read_op || (i_pass.op == OP_GETX) || (i_pass.op == OP_UPGRADE))) begin
      if ((act.send_valid && ((act.send_op == DAT_DATA_S) || (act.send_op == DAT_DATA_E))) ||
          (act.rsp_valid && (act.rsp_op == RSP_UPG_ACK)) ||
          (act.fwd_valid && !act.fwd_to_home && (act.fwd_op != FWD_INV))) begin
        new_copies = req_bit;
      end
    end
    if (stash_grant) begin
      new_copies = new_copies | (agent_vec_t'(1) << act.stash_target);
    end
  end

  // Agents of the marked groups but the requester
  assign others = old_holders & ~req_bit;
  assign others_count = count(others);
  assign holders_count = count(old_holders);

  // Copies after the RESOLVE of a read or an I/O read: the reader, and the
  // owner when it kept S
  assign entry_holders = holders(entry);
  assign resolve_copies = (read_op ? req_bit : '0) |
      (owner_keeps ? (agent_vec_t'(1) << i_pass.owner) : '0) | new_copies;
  assign req_group = group_of(i_pass.src);
  assign replier_group = group_of(i_pass.owner);

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
  always_comb begin
    // Entries written: P one owner, PS the owner and one waiting group,
    // S groups and no owner, I nobody
    if (entry_we) begin
      a_p_owner : assert (entry.state != DIR_P || (entry.sharers == '0));
      a_ps_waiter :
      assert (entry.state != DIR_PS || ((entry.sharers & (entry.sharers - 1'b1)) == '0));
      a_s_no_owner :
      assert (entry.state != DIR_S || ((entry.owner == '0) && (entry.sharers != '0)));
      a_i_empty : assert (entry.state != DIR_I || ((entry.owner == '0) && (entry.sharers == '0)));
      a_p_granted :
      assert (entry.state != DIR_P || (lookup && exclusive && (entry.owner == i_pass.src)) ||
              (stash_grant && (entry.owner == act.stash_target)));
    end

    // Never two writers: an exclusive grant records the requester as the
    // one owner and reaches every other agent of the marked groups
    if (exclusive) begin
      a_grant_owner : assert (entry_we && (entry.state == DIR_P) && (entry.owner == i_pass.src));
      a_grant_alone : assert ((old_holders & ~req_bit & ~reached) == '0);
      a_grant_kind : assert (!act.fwd_valid || (act.fwd_op == FWD_INV) || (act.fwd_op == FWD_GETX));
    end

    // Directory coverage: after a look-up every copy that was kept or
    // handed out lies in the owner or a marked group of the entry
    if (i_valid && lookup && act.valid) begin
      a_covered : assert (((kept_copies | new_copies) & ~result_holders) == '0);
    end

    // The same after the RESOLVE of a read or an I/O read
    if (i_valid && resolve && act.valid && owner_reply &&
        (read_op || (i_pass.op == OP_IO_READ))) begin
      a_resolve_covered : assert (entry_we && ((resolve_copies & ~entry_holders) == '0));
    end

    // An atomic in S invalidates every agent of every marked group, its
    // own requester included, with the acks to the home
    if (in_s && (i_pass.op == OP_ATOMIC) && (i_entry.sharers != '0) && act.valid) begin
      a_atomic_inv :
      assert (act.fwd_valid && (act.fwd_op == FWD_INV) && act.fwd_to_home &&
              (act.fwd_targets == old_holders) && act.need.replies &&
              (act.reply_from == old_holders));
    end

    // Every UPGRADE in S is served as a GETX: memory data in DATA_E, never
    // UPG_ACK, whether the requester's group is marked or not
    if (in_s && (i_pass.op == OP_UPGRADE) && act.valid) begin
      a_upgrade_data :
      assert (act.mem_rd && act.send_valid && (act.send_op == DAT_DATA_E) &&
              !(act.rsp_valid && (act.rsp_op == RSP_UPG_ACK)) && !act.error);
    end

    // A GETX or UPGRADE in S sends INV to every agent of every marked group
    // but the requester, with acks to the requester, and counts them
    if (in_s && ((i_pass.op == OP_GETX) || (i_pass.op == OP_UPGRADE)) && act.valid) begin
      a_getx_inv :
      assert ((others == '0) ? !act.fwd_valid :
              (act.fwd_valid && (act.fwd_op == FWD_INV) && !act.fwd_to_home &&
               (act.fwd_targets == others)));
      a_getx_acks : assert (act.send_valid && (act.send_acks == others_count));
      a_getx_owner :
      assert (entry_we && (entry.state == DIR_P) && (entry.owner == i_pass.src) &&
              (entry.sharers == '0));
    end

    // A read of a line in P(o) from another agent waits in PS with the
    // requester's group as its one waiter
    if (in_p && read_op && (i_pass.src != i_entry.owner) && act.valid) begin
      a_ps_group :
      assert (entry_we && (entry.state == DIR_PS) && (entry.owner == i_entry.owner) &&
              (entry.sharers == req_group) && !entry.recover);
      a_ps_forward :
      assert (act.fwd_valid && (act.fwd_targets == owner_bit) && !act.fwd_to_home &&
              (act.fwd_op == ((i_pass.op == OP_GETS) ? FWD_GETS : FWD_GET_INSTR)));
    end

    // Its RESOLVE marks the groups of the requester and of an owner that
    // kept S, and nothing else
    if (i_valid && resolve && read_op && owner_reply && act.valid) begin
      a_ps_resolve :
      assert (entry_we && (entry.state == DIR_S) && (entry.owner == '0) && !entry.recover &&
              (entry.sharers == (req_group | (owner_keeps ? replier_group : '0))));
    end
  end

  // Decisions the proof covers
  always_comb begin
    c_atomic_own :
    cover (in_s && (i_pass.op == OP_ATOMIC) && act.valid && ((req_bit & old_holders) != '0) &&
           (holders_count > ACK_W'(8)));
    c_upgrade_lost :
    cover (in_s && (i_pass.op == OP_UPGRADE) && act.valid && ((req_bit & old_holders) == '0));
    c_upgrade_all :
    cover (in_s && (i_pass.op == OP_UPGRADE) && act.valid && (others_count == ACK_W'(63)));
    c_steal : cover (exclusive && act.fwd_valid && (act.fwd_op == FWD_GETX));
    c_waiter : cover (in_p && read_op && (i_pass.src != i_entry.owner) && act.valid && entry_we);
    c_resolve_two :
    cover (i_valid && resolve && read_op && owner_keeps && act.valid &&
           (req_group != replier_group));
    c_resolve_one :
    cover (i_valid && resolve && read_op && owner_reply && !owner_keeps && act.valid);
    c_io_resolve :
    cover (i_valid && resolve && (i_pass.op == OP_IO_READ) && owner_keeps && act.valid);
    c_read_kept :
    cover (i_valid && lookup && act.valid && entry_we && (entry.state == DIR_S) &&
           ((kept_copies & ~req_bit) != '0) && (new_copies != '0));
    c_stash : cover (stash_grant);
  end

endmodule
