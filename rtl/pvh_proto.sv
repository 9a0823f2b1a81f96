// Home transition table, evaluated in D3. A LOOKUP pass decides from the
// corrected entry and the request; RESOLVE and RECOVER passes write their
// entry from what the tracker collected, without reading the old one. The
// table is combinational and decodes by event and state only, because its
// outputs load the AR and FWD output registers in the same cycle. The final
// pass of an I/O write with a stash hint records the target as owner and
// sends it the line, unless the stash registers refuse the hint. Above 16
// agents each sharer bit stands for a group of four agents.
module pvh_proto
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = FULL_AGENTS
) (
    input  logic       i_valid,
    input  pass_t      i_pass,
    input  logic       i_hit,
    input  dir_entry_t i_entry,
    input  logic       i_entry_ue,
    input  logic       i_stash_en,
    input  agent_vec_t i_stash_mask,
    output dir_entry_t o_entry,
    output logic       o_entry_we,
    output act_t       o_act,
    output err_evt_t   o_err,
    output err_cnt_t   o_err_cnt
);

  localparam agent_vec_t ALL_AGENTS = agent_mask(AGENTS);
  localparam sharer_vec_t ALL_SHARERS = build_sharers(AGENTS);
  localparam logic COARSE = coarse_build(AGENTS);

  // The ack count takes every marked group as whole
  if (COARSE && (((AGENTS % AGENT_GROUP) != 0) || (AGENTS > AGENT_GROUP * SHARERS_W)))
  begin : g_bad_groups
    $error("pvh_proto: %0d agents do not fill whole groups of %0d", AGENTS, AGENT_GROUP);
  end

  // Reasons in the protocol error info
  localparam logic [3:0] WHY_BAD_ADDR = 4'd1;
  localparam logic [3:0] WHY_OWNER_REQ = 4'd2;
  localparam logic [3:0] WHY_RESOLVE = 4'd3;
  localparam logic [3:0] WHY_PASS = 4'd4;

  // ---------------------------------------------------------------------
  // Entries written by the table
  // ---------------------------------------------------------------------
  function automatic dir_entry_t entry_i();
    return '{recover: 1'b0, sharers: '0, owner: '0, state: DIR_I};
  endfunction

  function automatic dir_entry_t entry_s(sharer_vec_t holders);
    return '{recover: 1'b0, sharers: holders, owner: '0, state: DIR_S};
  endfunction

  function automatic dir_entry_t entry_p(agent_t holder);
    return '{recover: 1'b0, sharers: '0, owner: holder, state: DIR_P};
  endfunction

  function automatic dir_entry_t entry_ps(agent_t holder, sharer_vec_t waiting);
    return '{recover: 1'b0, sharers: waiting, owner: holder, state: DIR_PS};
  endfunction

  function automatic dir_entry_t entry_recover();
    return '{recover: 1'b1, sharers: ALL_SHARERS, owner: '0, state: DIR_S};
  endfunction

  // ---------------------------------------------------------------------
  // Request against entry
  // ---------------------------------------------------------------------
  agent_t req;
  agent_t owner;
  agent_vec_t req_bit;
  agent_vec_t owner_bit;
  agent_vec_t sharers;
  agent_vec_t others;
  sharer_vec_t marked;
  sharer_vec_t req_mark;
  sharer_vec_t replier_mark;
  logic upgrade_kept;
  logic req_owner;
  ack_cnt_t others_acks;
  logic agent_op;
  logic start_recovery;

  assign req = i_pass.src;
  assign owner = i_entry.owner;
  assign req_bit = agent_vec_t'(1) << req;
  assign owner_bit = agent_vec_t'(1) << owner;
  assign others = sharers & ~req_bit;
  assign req_owner = (owner == req);

  // Sharer bits of the entry, the agents they stand for, the bits that the
  // requester and a replying owner add, and the acks an INV to the others
  // earns the requester
  if (COARSE) begin : g_coarse
    assign marked = i_entry.sharers & ALL_SHARERS;
    assign sharers = group_agents(marked) & ALL_AGENTS;
    assign req_mark = agent_group(req);
    assign replier_mark = agent_group(i_pass.owner);
    assign others_acks = group_ack_count(marked, req);
    // A group bit can be set again after the requester lost its copy, so a
    // marked group proves nothing and every UPGRADE in S gets data
    assign upgrade_kept = 1'b0;
  end else begin : g_precise
    assign sharers = sharer_agents(i_entry.sharers) & ALL_AGENTS;
    assign marked = agent_sharers(sharers);
    assign req_mark = agent_sharers(req_bit);
    assign replier_mark = agent_sharers(agent_vec_t'(1) << i_pass.owner);
    assign others_acks = ack_count(others);
    assign upgrade_kept = (sharers & req_bit) != '0;
  end

  assign agent_op = (i_pass.op == OP_GETS) || (i_pass.op == OP_GET_INSTR) ||
      (i_pass.op == OP_GETX) || (i_pass.op == OP_UPGRADE) || (i_pass.op == OP_PUTX) ||
      (i_pass.op == OP_EJECT) || (i_pass.op == OP_ATOMIC);

  // A PS entry without its tracker, a rebuilt entry or an uncorrectable one
  // is recovered before anything is served
  assign start_recovery = (i_entry.state == DIR_PS) || i_entry.recover || i_entry_ue ||
      (i_pass.op == OP_RECOVER);

  // RESOLVE: what the owner replied
  logic recalled;
  logic accepts;
  logic puts;
  logic ejected;
  logic putx;

  assign recalled = (i_pass.reply == RSP_RECALL_ACK) || (i_pass.reply == RSP_RECALL_DATA);
  assign accepts  = (i_pass.reply == RSP_ACCEPTS);
  assign puts     = (i_pass.reply == RSP_PUTS);
  assign ejected  = (i_pass.reply == RSP_EJECT);
  assign putx     = (i_pass.reply == RSP_PUTX);

  // Stash hint against the registers. A target beyond the build is refused
  // before its mask bit is looked at.
  agent_t stash_target;
  logic   stash_known;
  logic   stash_ok;
  logic   stash_dropped;

  assign stash_target = agent_t'(i_pass.hint.target);
  assign stash_known = (32'(i_pass.hint.target) < AGENTS);
  assign stash_ok = i_stash_en && stash_known && i_stash_mask[stash_target];
  assign stash_dropped = (i_pass.reply == RSP_STASH_DROPPED);

  // ---------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------
  act_t act;
  dir_entry_t entry;
  logic entry_we;
  logic [3:0] why;
  logic write_final;

  always_comb begin
    act = '0;
    entry = i_entry;
    entry_we = 1'b0;
    why = '0;
    write_final = 1'b0;

    act.valid = i_valid;
    act.trk = i_pass.trk;
    act.src = i_pass.src;
    act.txn = i_pass.txn;
    act.addr = i_pass.addr;
    act.op = i_pass.op;

    case (i_pass.kind)
      PASS_LOOKUP: begin
        if (i_pass.bad_addr) begin
          // Bad address: error, entry unchanged
          act.error = 1'b1;
          why = WHY_BAD_ADDR;
          if (agent_op) begin
            act.rsp_valid = 1'b1;
            act.rsp_op = RSP_ERROR;
          end
        end else if (!i_hit) begin
          // Miss: the directory cache parks the pass
          act.valid = 1'b0;
        end else if (start_recovery) begin
          // Broadcast recovery: recall every agent, then a RECOVER pass
          entry = entry_recover();
          entry_we = 1'b1;
          act.recover = 1'b1;
          act.need.replies = 1'b1;
          act.reply_from = ALL_AGENTS;
          act.fwd_valid = 1'b1;
          act.fwd_op = FWD_RECALL;
          act.fwd_targets = ALL_AGENTS;
          act.fwd_to_home = 1'b1;
        end else begin
          // PS never reaches the table: it is recovered above
          case (i_pass.op)
            // Reads
            OP_GETS, OP_GET_INSTR: begin
              unique case (i_entry.state)
                DIR_I: begin
                  act.mem_rd = 1'b1;
                  act.send_valid = 1'b1;
                  act.need.comp_ack = 1'b1;
                  entry_we = 1'b1;
                  if (i_pass.op == OP_GETS) begin
                    act.send_op = DAT_DATA_E;
                    entry = entry_p(req);
                  end else begin
                    act.send_op = DAT_DATA_S;
                    entry = entry_s(req_mark);
                  end
                end
                DIR_S: begin
                  act.mem_rd = 1'b1;
                  act.send_valid = 1'b1;
                  act.send_op = DAT_DATA_S;
                  act.need.comp_ack = 1'b1;
                  entry = entry_s(marked | req_mark);
                  entry_we = 1'b1;
                end
                DIR_P, DIR_PS: begin
                  if (req_owner) begin
                    act.error = 1'b1;
                    act.rsp_valid = 1'b1;
                    act.rsp_op = RSP_ERROR;
                    why = WHY_OWNER_REQ;
                  end else begin
                    act.fwd_valid = 1'b1;
                    act.fwd_op = (i_pass.op == OP_GETS) ? FWD_GETS : FWD_GET_INSTR;
                    act.fwd_targets = owner_bit;
                    act.need.replies = 1'b1;
                    act.reply_from = owner_bit;
                    act.need.comp_ack = 1'b1;
                    entry = entry_ps(owner, req_mark);
                    entry_we = 1'b1;
                  end
                end
              endcase
            end

            // Writes and upgrades
            OP_GETX, OP_UPGRADE: begin
              unique case (i_entry.state)
                DIR_I: begin
                  act.mem_rd = 1'b1;
                  act.send_valid = 1'b1;
                  act.send_op = DAT_DATA_E;
                  act.need.comp_ack = 1'b1;
                  entry = entry_p(req);
                  entry_we = 1'b1;
                end
                DIR_S: begin
                  // Acks go to the requester. An UPGRADE whose requester
                  // was invalidated meanwhile is served as a GETX, and so
                  // is every UPGRADE of a coarse build.
                  act.fwd_valid = (others != '0);
                  act.fwd_op = FWD_INV;
                  act.fwd_targets = others;
                  act.need.comp_ack = 1'b1;
                  entry = entry_p(req);
                  entry_we = 1'b1;
                  if ((i_pass.op == OP_UPGRADE) && upgrade_kept) begin
                    act.rsp_valid = 1'b1;
                    act.rsp_op = RSP_UPG_ACK;
                    act.rsp_acks = others_acks;
                  end else begin
                    act.mem_rd = 1'b1;
                    act.send_valid = 1'b1;
                    act.send_op = DAT_DATA_E;
                    act.send_acks = others_acks;
                  end
                end
                DIR_P, DIR_PS: begin
                  if (req_owner) begin
                    act.error = 1'b1;
                    act.rsp_valid = 1'b1;
                    act.rsp_op = RSP_ERROR;
                    why = WHY_OWNER_REQ;
                  end else begin
                    act.fwd_valid = 1'b1;
                    act.fwd_op = FWD_GETX;
                    act.fwd_targets = owner_bit;
                    act.need.comp_ack = 1'b1;
                    entry = entry_p(req);
                    entry_we = 1'b1;
                  end
                end
              endcase
            end

            // Write-backs
            OP_PUTX: begin
              act.rsp_valid = 1'b1;
              if ((i_entry.state == DIR_P) && req_owner) begin
                act.rsp_op = RSP_DBID;
                act.wr_cond = WR_FULL;
                act.need.mem_wr = 1'b1;
                entry = entry_i();
                entry_we = 1'b1;
              end else begin
                act.rsp_op = RSP_WB_ACK;
              end
            end

            OP_EJECT: begin
              act.rsp_valid = 1'b1;
              act.rsp_op = RSP_WB_ACK;
              if ((i_entry.state == DIR_P) && req_owner) begin
                entry = entry_i();
                entry_we = 1'b1;
              end
            end

            // Atomics, the recorded owner included
            OP_ATOMIC: begin
              act.rsp_valid = 1'b1;
              act.rsp_op = RSP_DBID;
              act.wr_cond = WR_ALU;
              act.need.comp_ack = 1'b1;
              act.need.data = 1'b1;
              act.need.operand = 1'b1;
              act.need.alu = 1'b1;
              act.need.mem_wr = 1'b1;
              entry = entry_i();
              entry_we = (i_entry.state != DIR_I);
              unique case (i_entry.state)
                DIR_I: begin
                  act.mem_rd = 1'b1;
                end
                DIR_S: begin
                  act.mem_rd = 1'b1;
                  act.fwd_valid = (sharers != '0);
                  act.fwd_op = FWD_INV;
                  act.fwd_targets = sharers;
                  act.fwd_to_home = 1'b1;
                  act.need.replies = (sharers != '0);
                  act.reply_from = sharers;
                end
                DIR_P, DIR_PS: begin
                  act.fwd_valid = 1'b1;
                  act.fwd_op = FWD_RECALL;
                  act.fwd_targets = owner_bit;
                  act.fwd_to_home = 1'b1;
                  act.need.replies = 1'b1;
                  act.reply_from = owner_bit;
                end
              endcase
            end

            // I/O reads
            OP_IO_READ: begin
              act.need.data = 1'b1;
              act.need.io   = 1'b1;
              unique case (i_entry.state)
                DIR_I, DIR_S: begin
                  act.mem_rd = 1'b1;
                end
                DIR_P, DIR_PS: begin
                  act.fwd_valid = 1'b1;
                  act.fwd_op = FWD_GETS;
                  act.fwd_targets = owner_bit;
                  act.fwd_to_home = 1'b1;
                  act.need.replies = 1'b1;
                  act.reply_from = owner_bit;
                  entry = entry_ps(owner, '0);
                  entry_we = 1'b1;
                end
              endcase
            end

            // I/O writes. The owner's data is sorted out on RESOLVE. A
            // line with no copy has no RESOLVE, so its look-up is final.
            OP_IO_WR_FULL, OP_IO_WR_PART: begin
              act.need.io = 1'b1;
              unique case (i_entry.state)
                DIR_I: begin
                  act.wr_cond = WR_IO;
                  act.need.mem_wr = 1'b1;
                  write_final = 1'b1;
                end
                DIR_S: begin
                  write_final = (sharers == '0);
                  act.fwd_valid = (sharers != '0);
                  act.fwd_op = FWD_INV;
                  act.fwd_targets = sharers;
                  act.fwd_to_home = 1'b1;
                  act.need.replies = (sharers != '0);
                  act.reply_from = sharers;
                  act.wr_cond = WR_IO;
                  act.need.mem_wr = 1'b1;
                  entry = entry_i();
                  entry_we = 1'b1;
                end
                DIR_P, DIR_PS: begin
                  act.fwd_valid = 1'b1;
                  act.fwd_op = FWD_RECALL;
                  act.fwd_targets = owner_bit;
                  act.fwd_to_home = 1'b1;
                  act.need.replies = 1'b1;
                  act.reply_from = owner_bit;
                  entry = entry_i();
                  entry_we = 1'b1;
                end
              endcase
            end

            // Flush and invalidate from the RAS engine
            OP_FLUSH, OP_INVAL: begin
              unique case (i_entry.state)
                DIR_I: begin
                end
                DIR_S: begin
                  act.fwd_valid = (sharers != '0);
                  act.fwd_op = FWD_INV;
                  act.fwd_targets = sharers;
                  act.fwd_to_home = 1'b1;
                  act.need.replies = (sharers != '0);
                  act.reply_from = sharers;
                  entry = entry_i();
                  entry_we = 1'b1;
                end
                DIR_P, DIR_PS: begin
                  act.fwd_valid = 1'b1;
                  act.fwd_op = FWD_RECALL;
                  act.fwd_targets = owner_bit;
                  act.fwd_to_home = 1'b1;
                  act.need.replies = 1'b1;
                  act.reply_from = owner_bit;
                  entry = entry_i();
                  entry_we = 1'b1;
                end
              endcase
            end

            OP_RECOVER: begin
            end

            default: begin
              act.error = 1'b1;
              why = WHY_PASS;
            end
          endcase
        end
      end

      PASS_RESOLVE: begin
        // Written from the replies alone. A RESOLVE after INV acks only
        // (no owner reply) leaves every job as the LOOKUP armed it.
        entry = entry_i();
        entry_we = 1'b1;
        case (i_pass.op)
          // Owner replies to FWD_GETS or FWD_GET_INSTR
          OP_GETS, OP_GET_INSTR: begin
            if (accepts) begin
              entry = entry_s(replier_mark | req_mark);
            end else if (puts) begin
              entry = entry_s(replier_mark | req_mark);
              act.wr_cond = WR_FULL;
              act.need.mem_wr = 1'b1;
            end else if (ejected) begin
              entry = entry_s(req_mark);
            end else if (putx) begin
              entry = entry_s(req_mark);
              act.wr_cond = WR_FULL;
              act.need.mem_wr = 1'b1;
            end else begin
              entry_we = 1'b0;
              act.error = 1'b1;
              why = WHY_RESOLVE;
            end
          end

          // The owner's reply to a forward from the home
          OP_IO_READ: begin
            if (accepts) begin
              entry = entry_s(replier_mark);
            end else if (puts) begin
              entry = entry_s(replier_mark);
              act.wr_cond = WR_FULL;
              act.need.mem_wr = 1'b1;
            end else if (putx) begin
              act.wr_cond = WR_FULL;
              act.need.mem_wr = 1'b1;
            end else if (!ejected) begin
              entry_we = 1'b0;
              act.error = 1'b1;
              why = WHY_RESOLVE;
            end
          end

          // Recalls: the I/O bytes win over the owner's, which only fill
          // the bytes a partial write left invalid. After the recall or the
          // last INV_ACK the pass is final. A dropped stash only writes I.
          OP_IO_WR_FULL: begin
            write_final = !stash_dropped;
            if (recalled) begin
              act.wr_cond = WR_IO;
              act.need.mem_wr = 1'b1;
            end
          end

          OP_IO_WR_PART: begin
            write_final = !stash_dropped;
            if (recalled) begin
              act.wr_cond = i_pass.reply_data ? WR_FULL : WR_IO;
              act.need.mem_wr = 1'b1;
            end
          end

          OP_ATOMIC: begin
            act.mem_rd = recalled && !i_pass.reply_data;
          end

          OP_FLUSH: begin
            if (recalled && i_pass.reply_data) begin
              act.wr_cond = WR_FULL;
              act.need.mem_wr = 1'b1;
            end
          end

          OP_INVAL: begin
          end

          // No replies to resolve
          OP_GETX, OP_UPGRADE, OP_PUTX, OP_EJECT, OP_RECOVER: begin
            entry_we = 1'b0;
            act.error = 1'b1;
            why = WHY_RESOLVE;
          end

          default: begin
            entry_we = 1'b0;
            act.error = 1'b1;
            why = WHY_RESOLVE;
          end
        endcase
      end

      PASS_RECOVER: begin
        // Every agent answered the recall; dirty data goes back to memory
        entry = entry_i();
        entry_we = 1'b1;
        if (i_pass.reply_data) begin
          act.wr_cond = WR_FULL;
          act.need.mem_wr = 1'b1;
        end
      end

      default: begin
        act.error = 1'b1;
        why = WHY_PASS;
      end
    endcase

    // Stashing write: the target owns the line in place of I, and gets it
    // from the slot. A partial write without the owner's dirty data reads
    // the line from memory for the copy alone.
    if (write_final && i_pass.hint.stash) begin
      if (stash_ok) begin
        entry = entry_p(stash_target);
        entry_we = 1'b1;
        act.need.stash = 1'b1;
        act.send_valid = 1'b1;
        act.send_op = DAT_DATA_STASH;
        act.stash_target = stash_target;
        if ((i_pass.op == OP_IO_WR_PART) &&
            ((i_pass.kind == PASS_LOOKUP) || !i_pass.reply_data)) begin
          act.mem_rd = 1'b1;
          act.stash_read = 1'b1;
        end
      end else begin
        act.stash_refused = 1'b1;
      end
    end
  end

  assign o_act = act;
  assign o_entry = entry;
  assign o_entry_we = act.valid && entry_we;

  // Protocol error: reason, reply, pass kind, entry state and operation
  always_comb begin
    o_err = '0;
    o_err.valid = act.valid && (why != '0);
    o_err.kind = ERR_PROTOCOL;
    o_err.addr = i_pass.addr;
    o_err.info = {why, i_pass.reply, i_pass.kind, i_entry.state, i_pass.op};
  end

  // Pass fields that only other units use
  logic unused_ok;
  assign unused_ok = ^{i_pass.amo, i_pass.dword, i_pass.ahead};

  // Counted where the table finds the error, apart from the record
  assign o_err_cnt = err_count_one(act.valid && (why != '0), ERR_PROTOCOL);

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  agent_vec_t invalidated;

  assign invalidated = (o_act.fwd_valid && (o_act.fwd_op == FWD_INV)) ? o_act.fwd_targets : '0;

  // The formal front end takes neither $countones nor $onehot0
  function automatic int count_agents(agent_vec_t agents);
    int count;
    count = 0;
    for (int a = 0; a < $bits(agent_vec_t); a++) begin
      count += int'(agents[a]);
    end
    return count;
  endfunction

  // The module has no clock, so the invariants are immediate assertions
  always_comb begin
    if (!i_valid) begin
      a_quiet : assert (!o_act.valid && !o_entry_we && !o_err.valid);
    end
    if (o_entry_we) begin
      a_agents : assert ((o_entry.sharers & ~ALL_SHARERS) == '0);
      a_owner : assert (32'(o_entry.owner) < AGENTS);
      a_i_clean :
      assert (o_entry.state != DIR_I || (o_entry.sharers == '0 && o_entry.owner == '0 &&
                                         !o_entry.recover));
      a_p_clean : assert (o_entry.state != DIR_P || o_entry.sharers == '0);
      a_s_clean : assert (o_entry.state != DIR_S || o_entry.owner == '0);
    end
    if (o_act.valid && o_act.fwd_valid) begin
      a_targets : assert (o_act.fwd_targets != '0 && (o_act.fwd_targets & ~ALL_AGENTS) == '0);
    end
    if (o_act.valid && o_act.need.replies) begin
      a_reply_from :
      assert (o_act.fwd_valid && o_act.reply_from != '0 && o_act.reply_from == o_act.fwd_targets);
    end
    if (o_act.valid && o_act.send_valid && (o_act.send_op == DAT_DATA_STASH)) begin
      a_stash_owner :
      assert (o_entry_we && o_entry.state == DIR_P && o_entry.owner == o_act.stash_target &&
              o_act.need.stash && !o_act.fwd_valid && !o_act.stash_refused);
    end
    if (o_act.valid && (o_act.stash_read || o_act.need.stash)) begin
      a_stash_job : assert (o_act.send_valid && o_act.send_op == DAT_DATA_STASH);
    end
    if (o_act.valid && o_act.stash_read) begin
      a_stash_read : assert (o_act.mem_rd && i_pass.op == OP_IO_WR_PART);
    end
    if (o_act.valid && o_act.stash_refused) begin
      a_stash_refused : assert (i_pass.hint.stash && !stash_ok && !o_act.need.stash);
    end
    // Acks to the requester never include its own, and the count it gets
    // is the number of agents invalidated. Home operations invalidate every
    // agent that the entry may name, the requester of an atomic included.
    if (o_act.valid && o_act.fwd_valid && (o_act.fwd_op == FWD_INV) && !o_act.fwd_to_home) begin
      a_inv_not_req : assert ((o_act.fwd_targets & req_bit) == '0);
    end
    if (o_act.valid && o_act.fwd_valid && (o_act.fwd_op == FWD_INV) && o_act.fwd_to_home) begin
      a_inv_every_holder : assert (o_act.fwd_targets == sharers);
    end
    if (o_act.valid && o_act.send_valid && (o_act.send_op == DAT_DATA_E)) begin
      a_ack_count : assert (int'(o_act.send_acks) == count_agents(invalidated));
    end
    if (o_entry_we && (o_entry.state == DIR_PS)) begin
      a_ps_one : assert ((o_entry.sharers & (o_entry.sharers - 1'b1)) == '0);
    end
    if (COARSE && o_act.valid && o_act.rsp_valid) begin
      a_coarse_no_upg_ack : assert (o_act.rsp_op != RSP_UPG_ACK);
    end
    if (i_valid && i_pass.kind == PASS_RESOLVE) begin
      a_reply_data :
      assert (i_pass.reply_data == (i_pass.reply == RSP_PUTS || i_pass.reply == RSP_PUTX ||
                                    i_pass.reply == RSP_RECALL_DATA));
    end
  end
`endif

endmodule
