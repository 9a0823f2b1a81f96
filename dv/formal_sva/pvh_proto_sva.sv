// Simulation form of the pvh_proto proof, bound into the top level where
// the table's decision is sampled on the clock. The assumption of the
// proof on the entries read is checked here as an assertion, and a copy of
// the table sees each pass without its stash hint.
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
    input logic       i_stash_en,
    input agent_vec_t i_stash_mask,
    input dir_entry_t o_entry,
    input logic       o_entry_we,
    input act_t       o_act
);

  localparam agent_vec_t ALL_AGENTS = agent_mask(AGENTS);
  localparam sharer_vec_t ALL_SHARERS = build_sharers(AGENTS);
  localparam logic COARSE = coarse_build(AGENTS);

  // Agents that sharer bits stand for: one each, or every agent of a group
  function automatic agent_vec_t marked_agents(sharer_vec_t sharers);
    return (COARSE ? group_agents(sharers) : sharer_agents(sharers)) & ALL_AGENTS;
  endfunction

  // Agents of the build that may hold the line by an entry
  function automatic agent_vec_t holders(dir_entry_t e);
    unique case (e.state)
      DIR_I:   return '0;
      DIR_S:   return marked_agents(e.sharers);
      DIR_P:   return (agent_vec_t'(1) << e.owner) & ALL_AGENTS;
      default: return marked_agents(e.sharers) | ((agent_vec_t'(1) << e.owner) & ALL_AGENTS);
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
  pass_t      plain_pass;
  dir_entry_t plain_entry;
  logic       plain_we;
  act_t       plain_act;
  dir_entry_t plain_result;
  act_t       act_but_refusal;
  act_t       act_but_stash;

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

  // The same pass without a hint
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

  // Stashing: the registers take the hint, the decision sends DATA_STASH,
  // or the pass is the RESOLVE after a drop
  assign io_write = (i_pass.op == OP_IO_WR_FULL) || (i_pass.op == OP_IO_WR_PART);
  assign stash_ok = i_stash_en && (int'(i_pass.hint.target) < AGENTS) &&
      i_stash_mask[agent_t'(i_pass.hint.target)];
  assign stash_grant = o_act.valid && o_act.send_valid && (o_act.send_op == DAT_DATA_STASH);
  assign stash_drop = i_valid && (i_pass.kind == PASS_RESOLVE) && io_write &&
      (i_pass.reply == RSP_STASH_DROPPED);
  assign plain_result = plain_we ? plain_entry : i_entry;

  // The decision with the fields a taken hint may change set as without it
  always_comb begin
    act_but_refusal = o_act;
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
      |-> (int'(o_entry.owner) < AGENTS) && ((o_entry.sharers & ~ALL_SHARERS) == '0) &&
          one_waiter && (COARSE || ((marked_agents(o_entry.sharers) &
                                     (agent_vec_t'(1) << o_entry.owner)) == '0)));
  a_s_no_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry_we && (o_entry.state == DIR_S)
      |-> (o_entry.owner == '0) && (o_entry.sharers != '0) && ((o_entry.sharers & ~ALL_SHARERS) == '0));
  a_i_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry_we && (o_entry.state == DIR_I) |-> (o_entry.owner == '0) && (o_entry.sharers == '0));
  a_p_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry_we && (o_entry.state == DIR_P)
      |-> (lookup && exclusive && (o_entry.owner == i_pass.src)) ||
          (stash_grant && (o_entry.owner == o_act.stash_target)));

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

  // A stash makes the target the one owner, where the pass without the
  // hint would leave the line in I, and writes memory as without it
  a_stash_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stash_grant |-> o_entry_we && (o_entry.state == DIR_P) &&
          (o_entry.owner == o_act.stash_target) &&
          (o_act.stash_target == agent_t'(i_pass.hint.target)) && o_act.need.stash);
  a_stash_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stash_grant |-> io_write && i_pass.hint.stash && stash_ok && !o_act.stash_refused);
  a_stash_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stash_grant |-> !exclusive && !o_act.fwd_valid && (plain_result.state == DIR_I) &&
          (!lookup || (old_holders == '0)) && !stash_drop);
  a_stash_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stash_grant |-> (o_act.wr_cond == plain_act.wr_cond) &&
          (o_act.need.mem_wr == plain_act.need.mem_wr) && !plain_act.send_valid &&
          !plain_act.mem_rd);
  a_stash_rest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stash_grant |-> act_but_stash == plain_act);
  a_stash_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_act.valid && o_act.stash_read |-> stash_grant && o_act.mem_rd &&
          (i_pass.op == OP_IO_WR_PART));

  // Otherwise a hint changes nothing, and a refused one is only counted
  a_hint_inert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !stash_grant |-> (o_entry_we == plain_we) &&
          (!o_entry_we || (o_entry == plain_entry)) && (act_but_refusal == plain_act) &&
          !o_act.need.stash && !o_act.stash_read);
  a_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_act.valid && o_act.stash_refused |-> io_write && i_pass.hint.stash && !stash_ok);

  // The RESOLVE after a drop writes I and asks for nothing
  a_drop_to_i :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stash_drop |-> o_entry_we && (o_entry.state == DIR_I) && (o_entry.owner == '0) &&
          (o_entry.sharers == '0) && o_act.valid && !o_act.error && !o_act.fwd_valid &&
          !o_act.rsp_valid && !o_act.send_valid && !o_act.mem_rd && (o_act.wr_cond == WR_NONE) &&
          (o_act.need == '0) && !o_act.stash_refused);

  // Coarse rows of the 64-agent build. The groups are expanded here by a
  // loop of our own rather than by the package's functions.
  if (COARSE) begin : g_coarse
    localparam int unsigned GROUP_SIZE = 4;

    function automatic agent_vec_t members(sharer_vec_t groups);
      agent_vec_t agents;
      agents = '0;
      for (int unsigned group = 0; group < SHARERS_W; group++) begin
        for (int unsigned member = 0; member < GROUP_SIZE; member++) begin
          agents[group*GROUP_SIZE+member] = groups[group];
        end
      end
      return agents & ALL_AGENTS;
    endfunction

    function automatic agent_vec_t coarse_holders(dir_entry_t e);
      unique case (e.state)
        DIR_I:   return '0;
        DIR_S:   return members(e.sharers);
        DIR_P:   return agent_vec_t'(1) << e.owner;
        default: return members(e.sharers) | (agent_vec_t'(1) << e.owner);
      endcase
    endfunction

    logic        read_op;
    logic        resolve;
    logic        owner_reply;
    logic        owner_keeps;
    logic        settled;
    logic        in_s;
    logic        in_p;
    agent_vec_t  prior;
    agent_vec_t  after;
    agent_vec_t  written;
    agent_vec_t  removed;
    agent_vec_t  dropped;
    agent_vec_t  handed;
    agent_vec_t  resolved;
    agent_vec_t  others;
    int          others_count;
    sharer_vec_t req_group;
    sharer_vec_t replier_group;
    dir_entry_t  result;

    assign read_op = (i_pass.op == OP_GETS) || (i_pass.op == OP_GET_INSTR);
    assign resolve = (i_pass.kind == PASS_RESOLVE);
    assign owner_reply = (i_pass.reply == RSP_ACCEPTS) || (i_pass.reply == RSP_PUTS) ||
        (i_pass.reply == RSP_EJECT) || (i_pass.reply == RSP_PUTX);
    assign owner_keeps = (i_pass.reply == RSP_ACCEPTS) || (i_pass.reply == RSP_PUTS);
    assign settled = i_valid && lookup && i_hit && !i_entry_ue && !i_entry.recover &&
        !i_pass.bad_addr;
    assign in_s = settled && (i_entry.state == DIR_S);
    assign in_p = settled && (i_entry.state == DIR_P);

    // Copies before and after the decision
    assign prior = coarse_holders(i_entry);
    assign result = o_entry_we ? o_entry : i_entry;
    assign after = coarse_holders(result);
    assign written = coarse_holders(o_entry);
    assign removed = (o_act.fwd_valid && ((o_act.fwd_op == FWD_INV) ||
                                          (o_act.fwd_op == FWD_GETX) ||
                                          (o_act.fwd_op == FWD_RECALL))) ? o_act.fwd_targets : '0;
    assign dropped = ((i_pass.op == OP_PUTX) || (i_pass.op == OP_EJECT)) ? req_bit : '0;
    assign others = prior & ~req_bit;
    assign others_count = $countones(others);
    assign req_group = sharer_vec_t'(1) << (i_pass.src >> 2);
    assign replier_group = sharer_vec_t'(1) << (i_pass.owner >> 2);

    // Copies handed out: data or an upgrade to the requester, straight or
    // through the owner, and a stash to its target
    always_comb begin
      handed = '0;
      if (o_act.valid && (read_op || (i_pass.op == OP_GETX) || (i_pass.op == OP_UPGRADE))) begin
        if ((o_act.send_valid && ((o_act.send_op == DAT_DATA_S) ||
                                  (o_act.send_op == DAT_DATA_E))) ||
            (o_act.rsp_valid && (o_act.rsp_op == RSP_UPG_ACK)) ||
            (o_act.fwd_valid && !o_act.fwd_to_home && (o_act.fwd_op != FWD_INV))) begin
          handed = req_bit;
        end
      end
      if (stash_grant) begin
        handed = handed | (agent_vec_t'(1) << o_act.stash_target);
      end
    end

    assign resolved = (read_op ? req_bit : '0) |
        (owner_keeps ? (agent_vec_t'(1) << i_pass.owner) : '0) | handed;

    // Directory coverage by the owner and the marked groups
    a_covered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && lookup && o_act.valid |-> ((prior & ~removed & ~dropped | handed) & ~after) == '0);
    a_resolve_covered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && resolve && o_act.valid && owner_reply && (read_op || (i_pass.op == OP_IO_READ))
        |-> o_entry_we && ((resolved & ~written) == '0));

    // An atomic in S invalidates its own requester too, acks to the home
    a_atomic_inv :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_s && (i_pass.op == OP_ATOMIC) && (i_entry.sharers != '0) && o_act.valid
        |-> o_act.fwd_valid && (o_act.fwd_op == FWD_INV) && o_act.fwd_to_home &&
            (o_act.fwd_targets == prior) && o_act.need.replies && (o_act.reply_from == prior));

    // Every UPGRADE in S is served as a GETX with memory data
    a_upgrade_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_s && (i_pass.op == OP_UPGRADE) && o_act.valid
        |-> o_act.mem_rd && o_act.send_valid && (o_act.send_op == DAT_DATA_E) &&
            !(o_act.rsp_valid && (o_act.rsp_op == RSP_UPG_ACK)) && !o_act.error);
    a_getx_inv :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_s && ((i_pass.op == OP_GETX) || (i_pass.op == OP_UPGRADE)) && o_act.valid
        |-> ((others == '0) ? !o_act.fwd_valid :
             (o_act.fwd_valid && (o_act.fwd_op == FWD_INV) && !o_act.fwd_to_home &&
              (o_act.fwd_targets == others))));
    a_getx_acks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_s && ((i_pass.op == OP_GETX) || (i_pass.op == OP_UPGRADE)) && o_act.valid
        |-> o_act.send_valid && (int'(o_act.send_acks) == others_count));
    a_getx_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_s && ((i_pass.op == OP_GETX) || (i_pass.op == OP_UPGRADE)) && o_act.valid
        |-> o_entry_we && (o_entry.state == DIR_P) && (o_entry.owner == i_pass.src) &&
            (o_entry.sharers == '0));

    // A read of a line in P waits in PS with its requester's group, and
    // the RESOLVE marks that group and the group of an owner that kept S
    a_ps_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_p && read_op && (i_pass.src != i_entry.owner) && o_act.valid
        |-> o_entry_we && (o_entry.state == DIR_PS) && (o_entry.owner == i_entry.owner) &&
            (o_entry.sharers == req_group) && !o_entry.recover);
    a_ps_forward :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_p && read_op && (i_pass.src != i_entry.owner) && o_act.valid
        |-> o_act.fwd_valid && (o_act.fwd_targets == (agent_vec_t'(1) << i_entry.owner)) &&
            !o_act.fwd_to_home &&
            (o_act.fwd_op == ((i_pass.op == OP_GETS) ? FWD_GETS : FWD_GET_INSTR)));
    a_ps_resolve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && resolve && read_op && owner_reply && o_act.valid
        |-> o_entry_we && (o_entry.state == DIR_S) && (o_entry.owner == '0) && !o_entry.recover &&
            (o_entry.sharers == (req_group | (owner_keeps ? replier_group : '0))));
  end

endmodule

bind pvh_top pvh_proto_sva #(
    .AGENTS(AGENTS)
) u_proto_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_valid     (proto_valid),
    .i_pass      (proto_pass),
    .i_hit       (proto_hit),
    .i_entry     (proto_entry_in),
    .i_entry_ue  (proto_ue),
    .i_stash_en  (cfg.stash_en),
    .i_stash_mask(cfg.stash_mask),
    .o_entry     (proto_entry_out),
    .o_entry_we  (proto_we),
    .o_act       (proto_act)
);
