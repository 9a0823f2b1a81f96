// Unit test of pvh_proto: every row of the home transition table and of the
// stashing table, checked against an expected table kept here, over an
// enumeration and random passes. A build of 64 agents is checked against the
// coarse rows, with sharer bit g standing for agents 4g to 4g + 3.
module tb_proto;
  import pvh_pkg::*;

  parameter int unsigned AGENTS = 16;

  logic i_valid;
  pass_t pass;
  logic hit;
  dir_entry_t entry_in;
  logic ue;
  logic stash_en;
  agent_vec_t stash_mask;
  dir_entry_t entry_out;
  logic entry_we;
  act_t act;
  err_evt_t err;
  err_cnt_t err_cnt;

  pvh_proto #(
      .AGENTS(AGENTS)
  ) dut (
      .i_valid     (i_valid),
      .i_pass      (pass),
      .i_hit       (hit),
      .i_entry     (entry_in),
      .i_entry_ue  (ue),
      .i_stash_en  (stash_en),
      .i_stash_mask(stash_mask),
      .o_entry     (entry_out),
      .o_entry_we  (entry_we),
      .o_act       (act),
      .o_err       (err),
      .o_err_cnt   (err_cnt)
  );

  int errors = 0;
  int checks = 0;

  localparam agent_vec_t EVERYONE = agent_vec_t'((64'd1 << AGENTS) - 1);

  // Sharer vector: one bit an agent, or above 16 agents one bit a group
  localparam bit COARSE = (AGENTS > 16);
  localparam int unsigned GROUP_SIZE = COARSE ? 4 : 1;
  localparam sharer_vec_t ALL_MARKS = sharer_vec_t'((64'd1 << (AGENTS / GROUP_SIZE)) - 1);

  // The sharer bit of an agent, and every agent that sharer bits stand for
  function automatic sharer_vec_t mark_of(int a);
    sharer_vec_t v = '0;
    v[a/GROUP_SIZE] = 1'b1;
    return v;
  endfunction

  function automatic agent_vec_t agents_of(sharer_vec_t marks);
    agent_vec_t v = '0;
    for (int a = 0; a < AGENTS; a++) v[a] = marks[a/GROUP_SIZE];
    return v;
  endfunction

  // ---------------------------------------------------------------------
  // Rows of the table
  // ---------------------------------------------------------------------
  typedef enum int {
    ROW_IDLE,
    ROW_MISS,
    ROW_BAD_ADDR,
    ROW_RECOVERY,
    ROW_OWNER_REQ,
    ROW_I_GETS,
    ROW_I_GET_INSTR,
    ROW_I_GETX,
    ROW_S_READ,
    ROW_S_GETX,
    ROW_S_UPG_SHARER,
    ROW_S_UPG_MARKED,
    ROW_P_READ,
    ROW_P_WRITE,
    ROW_P_PUTX_OWNER,
    ROW_P_EJECT_OWNER,
    ROW_WB_NON_OWNER,
    ROW_AMO_I,
    ROW_AMO_S,
    ROW_AMO_P,
    ROW_IO_READ_IS,
    ROW_IO_READ_P,
    ROW_IO_WR_I,
    ROW_IO_WR_S,
    ROW_IO_WR_P,
    ROW_MAINT_I,
    ROW_MAINT_S,
    ROW_MAINT_P,
    ROW_UNKNOWN_OP,
    ROW_RS_READ_ACCEPTS,
    ROW_RS_READ_PUTS,
    ROW_RS_READ_EJECT,
    ROW_RS_READ_PUTX,
    ROW_RS_IOR_ACCEPTS,
    ROW_RS_IOR_PUTS,
    ROW_RS_IOR_EJECT,
    ROW_RS_IOR_PUTX,
    ROW_RS_IOWF_RECALL,
    ROW_RS_IOWP_DATA,
    ROW_RS_IOWP_ACK,
    ROW_RS_AMO_DATA,
    ROW_RS_AMO_ACK,
    ROW_RS_FLUSH_DATA,
    ROW_RS_FLUSH_ACK,
    ROW_RS_INVAL,
    ROW_RS_ACKS_ONLY,
    ROW_RS_UNEXPECTED,
    ROW_RC_DATA,
    ROW_RC_CLEAN,
    ROW_COUNT
  } row_e;

  int row_hits[ROW_COUNT];

  // Rows of the stashing table, and the hint's fate at a final pass
  typedef enum int {
    SR_NONE,
    SR_I_FULL,
    SR_I_PART,
    SR_S_EMPTY,
    SR_S_LOOKUP,
    SR_P_LOOKUP,
    SR_P_TARGET_LOOKUP,
    SR_ACKS_FULL,
    SR_ACKS_PART,
    SR_RECALL_ACK_FULL,
    SR_RECALL_ACK_PART,
    SR_RECALL_DATA_FULL,
    SR_RECALL_DATA_PART,
    SR_DROPPED_FULL,
    SR_DROPPED_PART,
    SR_REFUSED_OFF,
    SR_REFUSED_AGENT,
    SR_REFUSED_ABSENT_MASKED_IN,
    SR_REFUSED_MASK,
    SR_REFUSED_SEVERAL,
    SR_COUNT
  } stash_row_e;

  int stash_hits[SR_COUNT];
  int refused_at_resolve = 0;
  int refused_at_lookup = 0;

  function automatic bit is_agent_op(trk_op_e op);
    return op inside {OP_GETS, OP_GET_INSTR, OP_GETX, OP_UPGRADE, OP_PUTX, OP_EJECT, OP_ATOMIC};
  endfunction

  function automatic agent_vec_t bit_of(agent_t a);
    agent_vec_t v = '0;
    v[a] = 1'b1;
    return v;
  endfunction

  function automatic row_e classify();
    agent_t r = pass.src;
    dir_state_e st = entry_in.state;
    bit own = (entry_in.owner == r);
    bit shr = agents_of(entry_in.sharers) [r];
    bit owner_state = (st == DIR_P);
    if (!i_valid) return ROW_IDLE;
    if (pass.kind == PASS_LOOKUP) begin
      if (pass.bad_addr) return ROW_BAD_ADDR;
      if (!hit) return ROW_MISS;
      if (st == DIR_PS || entry_in.recover || ue || pass.op == OP_RECOVER) return ROW_RECOVERY;
      case (pass.op)
        OP_GETS, OP_GET_INSTR: begin
          if (st == DIR_I) return (pass.op == OP_GETS) ? ROW_I_GETS : ROW_I_GET_INSTR;
          if (st == DIR_S) return ROW_S_READ;
          return own ? ROW_OWNER_REQ : ROW_P_READ;
        end
        OP_GETX, OP_UPGRADE: begin
          if (st == DIR_I) return ROW_I_GETX;
          if (st == DIR_S && pass.op == OP_UPGRADE && shr) begin
            return COARSE ? ROW_S_UPG_MARKED : ROW_S_UPG_SHARER;
          end
          if (st == DIR_S) return ROW_S_GETX;
          return own ? ROW_OWNER_REQ : ROW_P_WRITE;
        end
        OP_PUTX: return (owner_state && own) ? ROW_P_PUTX_OWNER : ROW_WB_NON_OWNER;
        OP_EJECT: return (owner_state && own) ? ROW_P_EJECT_OWNER : ROW_WB_NON_OWNER;
        OP_ATOMIC: return (st == DIR_I) ? ROW_AMO_I : (st == DIR_S) ? ROW_AMO_S : ROW_AMO_P;
        OP_IO_READ: return owner_state ? ROW_IO_READ_P : ROW_IO_READ_IS;
        OP_IO_WR_FULL, OP_IO_WR_PART:
        return (st == DIR_I) ? ROW_IO_WR_I : (st == DIR_S) ? ROW_IO_WR_S : ROW_IO_WR_P;
        OP_FLUSH, OP_INVAL:
        return (st == DIR_I) ? ROW_MAINT_I : (st == DIR_S) ? ROW_MAINT_S : ROW_MAINT_P;
        default: return ROW_UNKNOWN_OP;
      endcase
    end
    if (pass.kind == PASS_RESOLVE) begin
      case (pass.op)
        OP_GETS, OP_GET_INSTR: begin
          case (pass.reply)
            RSP_ACCEPTS: return ROW_RS_READ_ACCEPTS;
            RSP_PUTS: return ROW_RS_READ_PUTS;
            RSP_EJECT: return ROW_RS_READ_EJECT;
            RSP_PUTX: return ROW_RS_READ_PUTX;
            default: return ROW_RS_UNEXPECTED;
          endcase
        end
        OP_IO_READ: begin
          case (pass.reply)
            RSP_ACCEPTS: return ROW_RS_IOR_ACCEPTS;
            RSP_PUTS: return ROW_RS_IOR_PUTS;
            RSP_EJECT: return ROW_RS_IOR_EJECT;
            RSP_PUTX: return ROW_RS_IOR_PUTX;
            default: return ROW_RS_UNEXPECTED;
          endcase
        end
        OP_IO_WR_FULL:
        return (pass.reply inside {RSP_RECALL_ACK, RSP_RECALL_DATA}) ? ROW_RS_IOWF_RECALL :
            ROW_RS_ACKS_ONLY;
        OP_IO_WR_PART:
        return (pass.reply == RSP_RECALL_DATA) ? ROW_RS_IOWP_DATA :
            (pass.reply == RSP_RECALL_ACK) ? ROW_RS_IOWP_ACK : ROW_RS_ACKS_ONLY;
        OP_ATOMIC:
        return (pass.reply == RSP_RECALL_DATA) ? ROW_RS_AMO_DATA :
            (pass.reply == RSP_RECALL_ACK) ? ROW_RS_AMO_ACK : ROW_RS_ACKS_ONLY;
        OP_FLUSH:
        return (pass.reply == RSP_RECALL_DATA) ? ROW_RS_FLUSH_DATA :
            (pass.reply == RSP_RECALL_ACK) ? ROW_RS_FLUSH_ACK : ROW_RS_ACKS_ONLY;
        OP_INVAL: return ROW_RS_INVAL;
        default: return ROW_RS_UNEXPECTED;
      endcase
    end
    if (pass.kind == PASS_RECOVER) return pass.reply_data ? ROW_RC_DATA : ROW_RC_CLEAN;
    return ROW_UNKNOWN_OP;
  endfunction

  // The hint is taken only at the final pass of an I/O write: the look-up
  // of a line with no copy, or the RESOLVE after the last INV_ACK or the
  // recall reply. The RESOLVE after a drop is never final.
  function automatic bit is_io_write(trk_op_e op);
    return op inside {OP_IO_WR_FULL, OP_IO_WR_PART};
  endfunction

  function automatic bit final_pass(row_e row);
    if (!is_io_write(pass.op)) return 0;
    if (row == ROW_IO_WR_I) return 1;
    if (row == ROW_IO_WR_S) return (entry_in.sharers == '0);
    if (pass.kind == PASS_RESOLVE) return (pass.reply != RSP_STASH_DROPPED);
    return 0;
  endfunction

  // The three reasons to refuse a hint, each checked on its own
  function automatic bit target_known();
    return int'(pass.hint.target) < AGENTS;
  endfunction

  function automatic bit target_masked_in();
    return stash_mask[pass.hint.target];
  endfunction

  function automatic bit hint_taken();
    return stash_en && target_known() && target_masked_in();
  endfunction

  function automatic stash_row_e stash_classify(row_e row);
    bit part = (pass.op == OP_IO_WR_PART);
    if (!i_valid || !is_io_write(pass.op)) return SR_NONE;
    if (pass.kind == PASS_RESOLVE && pass.reply == RSP_STASH_DROPPED) begin
      return part ? SR_DROPPED_PART : SR_DROPPED_FULL;
    end
    if (!pass.hint.stash) return SR_NONE;
    if (final_pass(row)) begin
      bit off = !stash_en;
      bit absent = !target_known();
      bit masked_out = target_known() && !target_masked_in();
      if (int'(off) + int'(absent) + int'(masked_out) > 1) return SR_REFUSED_SEVERAL;
      if (off) return SR_REFUSED_OFF;
      if (absent) return target_masked_in() ? SR_REFUSED_ABSENT_MASKED_IN : SR_REFUSED_AGENT;
      if (masked_out) return SR_REFUSED_MASK;
      if (row == ROW_IO_WR_I) return part ? SR_I_PART : SR_I_FULL;
      if (row == ROW_IO_WR_S) return SR_S_EMPTY;
      if (pass.reply == RSP_RECALL_DATA) return part ? SR_RECALL_DATA_PART : SR_RECALL_DATA_FULL;
      if (pass.reply == RSP_RECALL_ACK) return part ? SR_RECALL_ACK_PART : SR_RECALL_ACK_FULL;
      return part ? SR_ACKS_PART : SR_ACKS_FULL;
    end
    if (row == ROW_IO_WR_S) return SR_S_LOOKUP;
    if (row == ROW_IO_WR_P) begin
      return (entry_in.owner == agent_t'(pass.hint.target)) ? SR_P_TARGET_LOOKUP : SR_P_LOOKUP;
    end
    return SR_NONE;
  endfunction

  // ---------------------------------------------------------------------
  // Expected outcome of a row
  // ---------------------------------------------------------------------
  typedef struct packed {
    bit         valid;
    bit         recover;
    bit         error;
    need_t      need;
    agent_vec_t reply_from;
    bit         fwd;
    fwd_op_e    fwd_op;
    agent_vec_t fwd_targets;
    bit         fwd_to_home;
    bit         rsp;
    rsp_op_e    rsp_op;
    ack_cnt_t   rsp_acks;
    bit         mem_rd;
    bit         send;
    dat_op_e    send_op;
    ack_cnt_t   send_acks;
    wr_cond_e   wr_cond;
    bit         blind;          // the entry must be written
    dir_entry_t result;         // entry after the pass
    bit         log;
    agent_t     stash_target;
    bit         stash_read;
    bit         stash_refused;
  } expect_t;

  function automatic dir_entry_t mk(dir_state_e st, agent_t owner, sharer_vec_t sharers,
                                    bit recover);
    dir_entry_t e = '0;
    e.state   = st;
    e.owner   = owner;
    e.sharers = sharer_vec_t'(sharers);
    e.recover = recover;
    return e;
  endfunction

  function automatic int count_ones(agent_vec_t v);
    int n = 0;
    for (int i = 0; i < AGENTS_MAX; i++) n += v[i];
    return n;
  endfunction

  // Reads, writes and upgrades end with COMP_ACK; atomics wait for the
  // operand, the line, the ALU and the memory write too.
  function automatic void set_fwd(ref expect_t x, input fwd_op_e op, input agent_vec_t targets,
                                  input bit to_home, input bit replies);
    if (targets == '0) return;
    x.fwd = 1;
    x.fwd_op = op;
    x.fwd_targets = targets;
    x.fwd_to_home = to_home;
    if (replies) begin
      x.need.replies = 1;
      x.reply_from   = targets;
    end
  endfunction

  function automatic expect_t expected(row_e row);
    expect_t x;
    agent_t r = pass.src;
    agent_t o = entry_in.owner;
    sharer_vec_t marks = entry_in.sharers;
    agent_vec_t sh = agents_of(marks);
    agent_vec_t rest = sh & ~bit_of(r);
    agent_t replier = pass.owner;
    x = '0;
    x.fwd_op = FWD_GETS;
    x.rsp_op = RSP_RETRY;
    x.send_op = DAT_DATA_S;
    x.wr_cond = WR_NONE;
    x.valid = 1;
    x.result = entry_in;
    case (row)
      ROW_IDLE, ROW_MISS: x.valid = 0;
      ROW_BAD_ADDR: begin
        x.error = 1;
        x.log   = 1;
        if (is_agent_op(pass.op)) begin
          x.rsp = 1;
          x.rsp_op = RSP_ERROR;
        end
      end
      ROW_UNKNOWN_OP: begin
        x.error = 1;
        x.log   = 1;
      end
      ROW_OWNER_REQ: begin
        x.error = 1;
        x.log = 1;
        x.rsp = 1;
        x.rsp_op = RSP_ERROR;
      end
      ROW_RECOVERY: begin
        x.recover = 1;
        set_fwd(x, FWD_RECALL, EVERYONE, 1, 1);
        x.result = mk(DIR_S, 0, ALL_MARKS, 1);
      end
      ROW_I_GETS: begin
        x.mem_rd = 1;
        x.send = 1;
        x.send_op = DAT_DATA_E;
        x.need.comp_ack = 1;
        x.result = mk(DIR_P, r, 0, 0);
      end
      ROW_I_GET_INSTR: begin
        x.mem_rd = 1;
        x.send = 1;
        x.send_op = DAT_DATA_S;
        x.need.comp_ack = 1;
        x.result = mk(DIR_S, 0, mark_of(r), 0);
      end
      ROW_I_GETX: begin
        x.mem_rd = 1;
        x.send = 1;
        x.send_op = DAT_DATA_E;
        x.need.comp_ack = 1;
        x.result = mk(DIR_P, r, 0, 0);
      end
      ROW_S_READ: begin
        x.mem_rd = 1;
        x.send = 1;
        x.send_op = DAT_DATA_S;
        x.need.comp_ack = 1;
        x.result = mk(DIR_S, 0, marks | mark_of(r), 0);
      end
      // An UPGRADE whose group is marked gets data like a GETX, because
      // the mark does not show that the requester still holds the line
      ROW_S_GETX, ROW_S_UPG_MARKED: begin
        set_fwd(x, FWD_INV, rest, 0, 0);
        x.mem_rd = 1;
        x.send = 1;
        x.send_op = DAT_DATA_E;
        x.send_acks = ack_cnt_t'(count_ones(rest));
        x.need.comp_ack = 1;
        x.result = mk(DIR_P, r, 0, 0);
      end
      ROW_S_UPG_SHARER: begin
        set_fwd(x, FWD_INV, rest, 0, 0);
        x.rsp = 1;
        x.rsp_op = RSP_UPG_ACK;
        x.rsp_acks = ack_cnt_t'(count_ones(rest));
        x.need.comp_ack = 1;
        x.result = mk(DIR_P, r, 0, 0);
      end
      ROW_P_READ: begin
        set_fwd(x, (pass.op == OP_GETS) ? FWD_GETS : FWD_GET_INSTR, bit_of(o), 0, 1);
        x.need.comp_ack = 1;
        x.result = mk(DIR_PS, o, mark_of(r), 0);
      end
      ROW_P_WRITE: begin
        set_fwd(x, FWD_GETX, bit_of(o), 0, 0);
        x.need.comp_ack = 1;
        x.result = mk(DIR_P, r, 0, 0);
      end
      ROW_P_PUTX_OWNER: begin
        x.rsp = 1;
        x.rsp_op = RSP_DBID;
        x.wr_cond = WR_FULL;
        x.need.mem_wr = 1;
        x.result = mk(DIR_I, 0, 0, 0);
      end
      ROW_P_EJECT_OWNER: begin
        x.rsp = 1;
        x.rsp_op = RSP_WB_ACK;
        x.result = mk(DIR_I, 0, 0, 0);
      end
      ROW_WB_NON_OWNER: begin
        x.rsp = 1;
        x.rsp_op = RSP_WB_ACK;
      end
      ROW_AMO_I, ROW_AMO_S, ROW_AMO_P: begin
        x.rsp = 1;
        x.rsp_op = RSP_DBID;
        x.wr_cond = WR_ALU;
        x.need.comp_ack = 1;
        x.need.data = 1;
        x.need.operand = 1;
        x.need.alu = 1;
        x.need.mem_wr = 1;
        x.mem_rd = (row != ROW_AMO_P);
        if (row == ROW_AMO_S) set_fwd(x, FWD_INV, sh, 1, 1);
        if (row == ROW_AMO_P) set_fwd(x, FWD_RECALL, bit_of(o), 1, 1);
        x.result = mk(DIR_I, 0, 0, 0);
      end
      ROW_IO_READ_IS: begin
        x.mem_rd = 1;
        x.need.data = 1;
        x.need.io = 1;
      end
      ROW_IO_READ_P: begin
        set_fwd(x, FWD_GETS, bit_of(o), 1, 1);
        x.need.data = 1;
        x.need.io = 1;
        x.result = mk(DIR_PS, o, 0, 0);
      end
      ROW_IO_WR_I: begin
        x.wr_cond = WR_IO;
        x.need.mem_wr = 1;
        x.need.io = 1;
      end
      ROW_IO_WR_S: begin
        set_fwd(x, FWD_INV, sh, 1, 1);
        x.wr_cond = WR_IO;
        x.need.mem_wr = 1;
        x.need.io = 1;
        x.result = mk(DIR_I, 0, 0, 0);
      end
      ROW_IO_WR_P: begin
        set_fwd(x, FWD_RECALL, bit_of(o), 1, 1);
        x.need.io = 1;
        x.result  = mk(DIR_I, 0, 0, 0);
      end
      ROW_MAINT_I: ;
      ROW_MAINT_S: begin
        set_fwd(x, FWD_INV, sh, 1, 1);
        x.result = mk(DIR_I, 0, 0, 0);
      end
      ROW_MAINT_P: begin
        set_fwd(x, FWD_RECALL, bit_of(o), 1, 1);
        x.result = mk(DIR_I, 0, 0, 0);
      end

      // RESOLVE and RECOVER write blind
      ROW_RS_READ_ACCEPTS: begin
        x.blind  = 1;
        x.result = mk(DIR_S, 0, mark_of(replier) | mark_of(r), 0);
      end
      ROW_RS_READ_PUTS: begin
        x.blind = 1;
        x.result = mk(DIR_S, 0, mark_of(replier) | mark_of(r), 0);
        x.wr_cond = WR_FULL;
        x.need.mem_wr = 1;
      end
      ROW_RS_READ_EJECT: begin
        x.blind  = 1;
        x.result = mk(DIR_S, 0, mark_of(r), 0);
      end
      ROW_RS_READ_PUTX: begin
        x.blind = 1;
        x.result = mk(DIR_S, 0, mark_of(r), 0);
        x.wr_cond = WR_FULL;
        x.need.mem_wr = 1;
      end
      ROW_RS_IOR_ACCEPTS: begin
        x.blind  = 1;
        x.result = mk(DIR_S, 0, mark_of(replier), 0);
      end
      ROW_RS_IOR_PUTS: begin
        x.blind = 1;
        x.result = mk(DIR_S, 0, mark_of(replier), 0);
        x.wr_cond = WR_FULL;
        x.need.mem_wr = 1;
      end
      ROW_RS_IOR_EJECT: begin
        x.blind  = 1;
        x.result = mk(DIR_I, 0, 0, 0);
      end
      ROW_RS_IOR_PUTX: begin
        x.blind = 1;
        x.result = mk(DIR_I, 0, 0, 0);
        x.wr_cond = WR_FULL;
        x.need.mem_wr = 1;
      end
      ROW_RS_IOWF_RECALL, ROW_RS_IOWP_ACK: begin
        x.blind = 1;
        x.result = mk(DIR_I, 0, 0, 0);
        x.wr_cond = WR_IO;
        x.need.mem_wr = 1;
      end
      ROW_RS_IOWP_DATA, ROW_RS_FLUSH_DATA, ROW_RC_DATA: begin
        x.blind = 1;
        x.result = mk(DIR_I, 0, 0, 0);
        x.wr_cond = WR_FULL;
        x.need.mem_wr = 1;
      end
      ROW_RS_AMO_ACK: begin
        x.blind  = 1;
        x.result = mk(DIR_I, 0, 0, 0);
        x.mem_rd = 1;
      end
      ROW_RS_AMO_DATA, ROW_RS_FLUSH_ACK, ROW_RS_INVAL, ROW_RS_ACKS_ONLY, ROW_RC_CLEAN: begin
        x.blind  = 1;
        x.result = mk(DIR_I, 0, 0, 0);
      end
      ROW_RS_UNEXPECTED: begin
        x.error = 1;
        x.log   = 1;
      end
      default: ;
    endcase
    return x;
  endfunction

  // A final pass that takes the hint writes P(target) where it would write
  // I, adds the stash reply to its needs and sends DATA_STASH to the
  // target. A partial write without the owner's dirty data also reads the
  // line for the copy. A refused hint leaves the pass as it was and is
  // counted. Nothing else changes: memory gets what it gets without a hint.
  function automatic void add_stash(ref expect_t x, input row_e row);
    if (!x.valid || !final_pass(row) || !pass.hint.stash) return;
    if (!hint_taken()) begin
      x.stash_refused = 1;
      return;
    end
    x.blind = 1;
    x.result = mk(DIR_P, agent_t'(pass.hint.target), 0, 0);
    x.need.stash = 1;
    x.send = 1;
    x.send_op = DAT_DATA_STASH;
    x.send_acks = 0;
    x.stash_target = agent_t'(pass.hint.target);
    if (pass.op == OP_IO_WR_PART && (pass.kind == PASS_LOOKUP || !pass.reply_data)) begin
      x.mem_rd = 1;
      x.stash_read = 1;
    end
  endfunction

  // ---------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------
  function automatic string describe(row_e row);
    return $sformatf(
        "%s: kind %s op %s src %0d entry %s o%0d sh %h rec %0d ue %0d hit %0d bad %0d reply %s hint %0d:%0d en %0d mask %h",
        row.name(),
        pass.kind.name(),
        pass.op.name(),
        pass.src,
        entry_in.state.name(),
        entry_in.owner,
        entry_in.sharers,
        entry_in.recover,
        ue,
        hit,
        pass.bad_addr,
        pass.reply.name(),
        pass.hint.stash,
        pass.hint.target,
        stash_en,
        stash_mask
    );
  endfunction

  function automatic void expect_eq(bit ok, string what, row_e row);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %s: %s", what, describe(row));
    end
  endfunction

  task automatic apply_and_check();
    row_e row;
    expect_t x;
    dir_entry_t result;
    #1;
    row = classify();
    x   = expected(row);
    add_stash(x, row);
    row_hits[row]++;
    stash_hits[stash_classify(row)]++;
    if (x.stash_refused) begin
      if (pass.kind == PASS_LOOKUP) refused_at_lookup++;
      else refused_at_resolve++;
    end
    expect_eq(act.valid == x.valid, "act valid", row);
    // Every protocol error is counted once, in its own cycle
    for (int e = 0; e < ERR_TYPES; e++) begin
      expect_eq(int'(err_cnt[e]) == ((x.valid && x.log && e == int'(ERR_PROTOCOL)) ? 1 : 0),
                $sformatf("error count of type %0d is %0d", e, err_cnt[e]), row);
    end
    if (!x.valid) begin
      expect_eq(!entry_we && !err.valid, "write or log without a decision", row);
      return;
    end
    expect_eq(
        act.trk == pass.trk && act.src == pass.src && act.txn == pass.txn &&
              act.addr == pass.addr && act.op == pass.op,
        "request copy", row);
    expect_eq(!act.park && !act.replay, "park or replay from the table", row);
    expect_eq(act.recover == x.recover, "recover", row);
    expect_eq(act.error == x.error, "error", row);
    expect_eq(act.need == x.need, $sformatf("needs %b, expected %b", act.need, x.need), row);
    expect_eq(act.reply_from == x.reply_from, "reply_from", row);
    expect_eq(act.fwd_valid == x.fwd, "fwd valid", row);
    if (x.fwd) begin
      expect_eq(
          act.fwd_op == x.fwd_op && act.fwd_targets == x.fwd_targets &&
                act.fwd_to_home == x.fwd_to_home,
          $sformatf("fwd %s %h %0d", act.fwd_op.name(), act.fwd_targets, act.fwd_to_home), row);
    end
    expect_eq(act.rsp_valid == x.rsp, "rsp valid", row);
    if (x.rsp) begin
      expect_eq(act.rsp_op == x.rsp_op && act.rsp_acks == x.rsp_acks, $sformatf(
                "rsp %s %0d", act.rsp_op.name(), act.rsp_acks), row);
    end
    expect_eq(act.mem_rd == x.mem_rd, "mem_rd", row);
    expect_eq(act.send_valid == x.send, "send valid", row);
    if (x.send) begin
      expect_eq(act.send_op == x.send_op && act.send_acks == x.send_acks, $sformatf(
                "send %s %0d", act.send_op.name(), act.send_acks), row);
    end
    expect_eq(act.wr_cond == x.wr_cond, $sformatf("wr_cond %s", act.wr_cond.name()), row);
    expect_eq(
        act.stash_target == x.stash_target && act.stash_read == x.stash_read &&
                  act.stash_refused == x.stash_refused,
        $sformatf(
        "stash target %0d read %0d refused %0d", act.stash_target, act.stash_read, act.stash_refused
        ), row);
    // The entry after the pass; blind passes must write
    result = entry_we ? entry_out : entry_in;
    expect_eq(result == x.result, $sformatf(
              "entry %s o%0d sh %h rec %0d",
              result.state.name(),
              result.owner,
              result.sharers,
              result.recover
              ), row);
    if (x.blind) expect_eq(entry_we, "blind write missing", row);
    expect_eq(err.valid == x.log, "protocol error log", row);
    if (x.log) begin
      expect_eq(err.kind == ERR_PROTOCOL && err.addr == pass.addr, "protocol error event", row);
    end
  endtask

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------
  function automatic agent_t rand_agent();
    return agent_t'($urandom_range(AGENTS - 1, 0));
  endfunction

  function automatic agent_vec_t rand_sharers();
    return agent_vec_t'({$urandom, $urandom}) & EVERYONE;
  endfunction

  // Sharer bits of the build, as an entry holds them
  function automatic sharer_vec_t rand_marks();
    return sharer_vec_t'($urandom) & ALL_MARKS;
  endfunction

  // A hint on every pass, which only I/O writes may act on, and stash
  // registers that take about half of the hints
  task automatic rand_stash();
    pass.hint.stash = $urandom_range(1, 0);
    pass.hint.target = ($urandom_range(3, 0) == 0) ? STASH_TGT_W'($urandom) :
        STASH_TGT_W'(rand_agent());
    stash_en = ($urandom_range(5, 0) != 0);
    stash_mask = ($urandom_range(3, 0) == 0) ? agent_vec_t'({$urandom, $urandom}) : '1;
  endtask

  task automatic base_pass(pass_kind_e kind, trk_op_e op);
    pass = '0;
    pass.kind = kind;
    pass.trk = trk_t'($urandom);
    pass.op = op;
    pass.src = rand_agent();
    pass.txn = txn_t'($urandom);
    pass.addr = line_addr_t'({$urandom, $urandom});
    pass.amo = amo_op_e'($urandom_range(6, 0));
    pass.dword = dword_idx_t'($urandom);
    pass.reply = RSP_RETRY;
    rand_stash();
  endtask

  // Sharer patterns around the requester: its own bit, the neighbouring
  // agents' (or groups') bits, everyone
  function automatic sharer_vec_t pattern(int k, agent_t r);
    int a = (r + GROUP_SIZE) % AGENTS;
    int b = (r + AGENTS - GROUP_SIZE) % AGENTS;
    case (k)
      0: return '0;
      1: return mark_of(r);
      2: return mark_of(r) | mark_of(a) | mark_of(b);
      3: return mark_of(a) | mark_of(b);
      4: return ALL_MARKS;
      default: return ALL_MARKS & ~mark_of(r);
    endcase
  endfunction

  task automatic run_lookups();
    for (int op = 0; op < 16; op++) begin
      for (int st = 0; st < 4; st++) begin
        for (int srcsel = 0; srcsel < 3; srcsel++) begin
          for (int own = 0; own < 2; own++) begin
            for (int k = 0; k < 6; k++) begin
              for (int flags = 0; flags < 16; flags++) begin
                base_pass(PASS_LOOKUP, trk_op_e'(op));
                pass.src = (srcsel == 0) ? agent_t'(0) : (srcsel == 1) ? agent_t'(AGENTS - 1) :
                    rand_agent();
                pass.bad_addr = flags[0];
                i_valid = 1'b1;
                hit = flags[1];
                ue = flags[2];
                entry_in = '0;
                entry_in.state = dir_state_e'(st);
                entry_in.recover = flags[3];
                // Fields a state does not use stay zero, as stored
                if (st == DIR_P || st == DIR_PS) begin
                  entry_in.owner = own ? pass.src :
                      agent_t'((pass.src + 1 + $urandom_range(AGENTS - 2, 0)) % AGENTS);
                end
                if (st == DIR_S || st == DIR_PS) entry_in.sharers = pattern(k, pass.src);
                if (st == DIR_PS && entry_in.sharers == '0) entry_in.sharers = mark_of(pass.src);
                apply_and_check();
              end
            end
          end
        end
      end
    end
  endtask

  task automatic run_resolves();
    rsp_op_e replies[8] = '{
        RSP_RETRY,
        RSP_ACCEPTS,
        RSP_PUTS,
        RSP_EJECT,
        RSP_PUTX,
        RSP_RECALL_ACK,
        RSP_RECALL_DATA,
        RSP_STASH_DROPPED
    };
    for (int op = 0; op < 16; op++) begin
      for (int y = 0; y < 8; y++) begin
        for (int n = 0; n < 40; n++) begin
          base_pass(PASS_RESOLVE, trk_op_e'(op));
          pass.reply = replies[y];
          pass.reply_data = (replies[y] inside {RSP_PUTS, RSP_PUTX, RSP_RECALL_DATA});
          pass.owner = rand_agent();
          i_valid = 1'b1;
          hit = $urandom_range(1, 0);
          ue = $urandom_range(1, 0);
          // Whatever the entry holds, the pass writes blind
          entry_in = dir_entry_t'($urandom);
          entry_in.sharers &= ALL_MARKS;
          apply_and_check();
        end
      end
    end
    for (int op = 0; op < 16; op++) begin
      for (int n = 0; n < 40; n++) begin
        base_pass(PASS_RECOVER, trk_op_e'(op));
        pass.reply_data = $urandom_range(1, 0);
        pass.reply = pass.reply_data ? RSP_RECALL_DATA : RSP_RECALL_ACK;
        i_valid = 1'b1;
        hit = $urandom_range(1, 0);
        ue = 1'b0;
        entry_in = dir_entry_t'($urandom);
        entry_in.sharers &= ALL_MARKS;
        apply_and_check();
      end
    end
  endtask

  task automatic run_random(int n);
    for (int i = 0; i < n; i++) begin
      int pick = $urandom_range(9, 0);
      base_pass((pick < 7) ? PASS_LOOKUP : (pick < 9) ? PASS_RESOLVE : PASS_RECOVER,
                trk_op_e'($urandom_range(13, 0)));
      i_valid = ($urandom_range(19, 0) != 0);
      hit = ($urandom_range(7, 0) != 0);
      ue = ($urandom_range(15, 0) == 0);
      pass.bad_addr = ($urandom_range(15, 0) == 0);
      entry_in = '0;
      entry_in.state = dir_state_e'($urandom_range(3, 0));
      entry_in.recover = ($urandom_range(15, 0) == 0);
      if (entry_in.state inside {DIR_P, DIR_PS}) begin
        entry_in.owner = ($urandom_range(3, 0) == 0) ? pass.src : rand_agent();
      end
      if (entry_in.state inside {DIR_S, DIR_PS}) entry_in.sharers = rand_marks();
      if (pass.kind != PASS_LOOKUP) begin
        pass.bad_addr = 1'b0;
        pass.owner = rand_agent();
        pass.reply = rsp_op_e'($urandom_range(13, 0));
        if ($urandom_range(9, 0) == 0) pass.reply = RSP_STASH_DROPPED;
        pass.reply_data = (pass.reply inside {RSP_PUTS, RSP_PUTX, RSP_RECALL_DATA});
      end
      apply_and_check();
    end
  endtask

  // An atomic whose lookup finds a line to recover: the recovery lookup,
  // the RECOVER pass and the lookup after it together send one DBID and
  // ask for one operand, whatever the entry held.
  task automatic run_atomic_recovery();
    for (int n = 0; n < 400; n++) begin
      int dbids;
      int operands;
      trk_t trk;
      agent_t src;
      txn_t txn;
      line_addr_t addr;
      dir_state_e st;
      dbids = 0;
      operands = 0;
      base_pass(PASS_LOOKUP, OP_ATOMIC);
      trk = pass.trk;
      src = pass.src;
      txn = pass.txn;
      addr = pass.addr;
      i_valid = 1'b1;
      hit = 1'b1;
      ue = 1'b0;
      entry_in = '0;
      case (n % 4)
        0: ue = 1'b1;
        1: begin
          entry_in.state   = DIR_PS;
          entry_in.owner   = rand_agent();
          entry_in.sharers = rand_marks() | mark_of(rand_agent());
        end
        2: begin
          entry_in.state   = DIR_S;
          entry_in.recover = 1'b1;
          entry_in.sharers = ALL_MARKS;
        end
        default: begin
          st = dir_state_e'($urandom_range(2, 0));
          entry_in.state = st;
          if (st == DIR_P) entry_in.owner = rand_agent();
          if (st == DIR_S) entry_in.sharers = rand_marks() | mark_of(src);
          ue = 1'b1;
        end
      endcase
      apply_and_check();
      if (act.rsp_valid && act.rsp_op == RSP_DBID) dbids++;
      if (act.need.operand) operands++;
      expect_eq(act.recover, "atomic lookup did not start the recovery", ROW_RECOVERY);

      // Every agent answered the recall
      base_pass(PASS_RECOVER, OP_ATOMIC);
      pass.trk = trk;
      pass.src = src;
      pass.txn = txn;
      pass.addr = addr;
      pass.reply_data = $urandom_range(1, 0);
      pass.reply = pass.reply_data ? RSP_RECALL_DATA : RSP_RECALL_ACK;
      hit = $urandom_range(1, 0);
      ue = 1'b0;
      entry_in = dir_entry_t'($urandom);
      entry_in.sharers &= ALL_MARKS;
      apply_and_check();
      if (act.rsp_valid && act.rsp_op == RSP_DBID) dbids++;
      if (act.need.operand) operands++;

      // The lookup again, on the I entry the recovery wrote
      base_pass(PASS_LOOKUP, OP_ATOMIC);
      pass.trk = trk;
      pass.src = src;
      pass.txn = txn;
      pass.addr = addr;
      hit = 1'b1;
      ue = 1'b0;
      entry_in = '0;
      apply_and_check();
      if (act.rsp_valid && act.rsp_op == RSP_DBID) dbids++;
      if (act.need.operand) operands++;

      expect_eq(dbids == 1, $sformatf("atomic through recovery sent %0d DBIDs", dbids), ROW_AMO_I);
      expect_eq(operands == 1, $sformatf("atomic through recovery asked for %0d operands", operands
                ), ROW_AMO_I);
    end
  endtask

  // Stashing writes: every row of the stashing table against every way the
  // registers can take or refuse the hint, for targets at both ends of the
  // build and beyond it
  task automatic set_registers(int variant, agent_t tgt);
    stash_en   = 1'b1;
    stash_mask = '1;
    case (variant)
      1: stash_en = 1'b0;
      // Every target is an agent of a 64-agent build
      2: if (AGENTS < 64) pass.hint.target = STASH_TGT_W'($urandom_range(63, AGENTS));
      3: stash_mask[tgt] = 1'b0;
      4: stash_mask = '0;
      default: ;
    endcase
    // Mask bits of the other agents must not matter
    if (variant != 4 && $urandom_range(1, 0) == 1) begin
      stash_mask = stash_mask & (agent_vec_t'({$urandom, $urandom}) | bit_of(tgt));
    end
  endtask

  task automatic run_stash();
    for (int op = int'(OP_IO_WR_FULL); op <= int'(OP_IO_WR_PART); op++) begin
      for (int scene = 0; scene < 11; scene++) begin
        for (int variant = 0; variant < 5; variant++) begin
          for (int n = 0; n < 12; n++) begin
            agent_t tgt = (n == 0) ? agent_t'(0) : (n == 1) ? agent_t'(AGENTS - 1) : rand_agent();
            base_pass((scene < 6) ? PASS_LOOKUP : PASS_RESOLVE, trk_op_e'(op));
            pass.hint.stash  = 1'b1;
            pass.hint.target = STASH_TGT_W'(tgt);
            set_registers(variant, tgt);
            i_valid = 1'b1;
            hit = 1'b1;
            ue = 1'b0;
            entry_in = '0;
            case (scene)
              // Look-ups: I, S with and without the target, S without
              // sharers, P(o) and P(target)
              0: ;
              1: begin
                entry_in.state   = DIR_S;
                entry_in.sharers = rand_marks() | mark_of(tgt);
              end
              2: begin
                entry_in.state = DIR_S;
                entry_in.sharers = (rand_marks() & ~mark_of(tgt)) |
                    mark_of((tgt + GROUP_SIZE) % AGENTS);
              end
              3: entry_in.state = DIR_S;
              4: begin
                entry_in.state = DIR_P;
                entry_in.owner = agent_t'((tgt + 1 + $urandom_range(AGENTS - 2, 0)) % AGENTS);
              end
              5: begin
                entry_in.state = DIR_P;
                entry_in.owner = tgt;
              end
              // RESOLVE after the INV_ACKs, RECALL_ACK, RECALL_DATA, a drop
              // and a cancel (which the tracker also reports as a drop)
              6: pass.reply = RSP_RETRY;
              7: pass.reply = RSP_RECALL_ACK;
              8: pass.reply = RSP_RECALL_DATA;
              default: pass.reply = RSP_STASH_DROPPED;
            endcase
            if (pass.kind == PASS_RESOLVE) begin
              pass.reply_data = (pass.reply == RSP_RECALL_DATA);
              pass.owner = (scene == 7 || scene == 8) && n[0] ? tgt : rand_agent();
              hit = $urandom_range(1, 0);
              entry_in = (scene >= 9) ? mk(DIR_P, tgt, 0, 0) : dir_entry_t'($urandom);
              entry_in.sharers &= ALL_MARKS;
            end else begin
              // A look-up has no reply, whatever its reply fields hold
              pass.reply_data = $urandom_range(1, 0);
            end
            apply_and_check();
          end
        end
      end
    end

    // No hint, or a hint on a pass that is not final, changes nothing
    for (int n = 0; n < 2000; n++) begin
      base_pass(($urandom_range(1, 0) == 0) ? PASS_LOOKUP : PASS_RESOLVE, ($urandom_range(1, 0
                ) == 0) ? OP_IO_WR_FULL : OP_IO_WR_PART);
      pass.hint.stash = 1'b0;
      pass.hint.target = STASH_TGT_W'($urandom);
      i_valid = 1'b1;
      hit = 1'b1;
      ue = 1'b0;
      entry_in = '0;
      entry_in.state = dir_state_e'($urandom_range(2, 0));
      if (entry_in.state == DIR_S) entry_in.sharers = rand_marks() | mark_of(rand_agent());
      if (entry_in.state == DIR_P) entry_in.owner = rand_agent();
      if (pass.kind == PASS_RESOLVE) begin
        pass.reply = ($urandom_range(1, 0) == 0) ? RSP_RECALL_ACK : RSP_RECALL_DATA;
        pass.reply_data = (pass.reply == RSP_RECALL_DATA);
        pass.owner = rand_agent();
      end
      apply_and_check();
      expect_eq(!act.stash_refused && !act.need.stash && act.send_op != DAT_DATA_STASH,
                "stash without a hint", ROW_IO_WR_I);
    end
  endtask

  // Cases of the coarse rows worked by hand, group g being agents 4g to
  // 4g + 3. The expected values are literals.
  task automatic coarse_case(string name, trk_op_e op, agent_t src, dir_state_e st, agent_t owner,
                             sharer_vec_t marks, bit x_fwd, fwd_op_e x_fwd_op,
                             agent_vec_t x_targets, bit x_to_home, bit x_send, dat_op_e x_send_op,
                             ack_cnt_t x_acks, dir_state_e x_st, agent_t x_owner,
                             sharer_vec_t x_marks);
    base_pass(PASS_LOOKUP, op);
    pass.src = src;
    pass.hint = '0;
    i_valid = 1'b1;
    hit = 1'b1;
    ue = 1'b0;
    entry_in = '0;
    entry_in.state = st;
    entry_in.owner = owner;
    entry_in.sharers = marks;
    #1;
    expect_eq(
        act.valid && act.fwd_valid == x_fwd && (!x_fwd || (act.fwd_op == x_fwd_op &&
              act.fwd_targets == x_targets && act.fwd_to_home == x_to_home)),
        $sformatf(
        "%s: fwd %0d %s %h home %0d",
        name,
        act.fwd_valid,
        act.fwd_op.name(),
        act.fwd_targets,
        act.fwd_to_home
        ), ROW_S_GETX);
    expect_eq(
        act.send_valid == x_send && (!x_send || (act.send_op == x_send_op &&
              act.send_acks == x_acks)),
        $sformatf(
        "%s: send %0d %s acks %0d", name, act.send_valid, act.send_op.name(), act.send_acks),
        ROW_S_GETX);
    expect_eq(!(act.rsp_valid && act.rsp_op == RSP_UPG_ACK), $sformatf("%s: UPG_ACK", name),
              ROW_S_GETX);
    expect_eq(
        entry_we && entry_out.state == x_st && entry_out.owner == x_owner &&
              entry_out.sharers == x_marks && !entry_out.recover,
        $sformatf(
        "%s: entry %s o%0d sh %h", name, entry_out.state.name(), entry_out.owner, entry_out.sharers
        ), ROW_S_GETX);
  endtask

  task automatic coarse_resolve(string name, trk_op_e op, agent_t src, agent_t replier,
                                rsp_op_e reply, sharer_vec_t x_marks);
    base_pass(PASS_RESOLVE, op);
    pass.src = src;
    pass.hint = '0;
    pass.owner = replier;
    pass.reply = reply;
    pass.reply_data = (reply inside {RSP_PUTS, RSP_PUTX});
    i_valid = 1'b1;
    hit = 1'b1;
    ue = 1'b0;
    entry_in = '0;
    #1;
    expect_eq(
        entry_we && entry_out.state == DIR_S && entry_out.owner == 0 &&
              entry_out.sharers == x_marks,
        $sformatf("%s: entry %s sh %h", name, entry_out.state.name(), entry_out.sharers),
        ROW_RS_READ_ACCEPTS);
  endtask

  task automatic run_coarse_cases();
    // The upgrade of the coarse mode's own example: agent 1 lost its copy
    // and group 0 was marked again by agent 2
    coarse_case("upgrade, own group re-marked", OP_UPGRADE, 1, DIR_S, 0, 16'h0005, 1, FWD_INV,
                64'h0000_0000_0000_0F0D, 0, 1, DAT_DATA_E, 7, DIR_P, 1, 16'h0000);
    coarse_case("upgrade, own group alone", OP_UPGRADE, 0, DIR_S, 0, 16'h0001, 1, FWD_INV,
                64'h0000_0000_0000_000E, 0, 1, DAT_DATA_E, 3, DIR_P, 0, 16'h0000);
    coarse_case("GETX, every group", OP_GETX, 9, DIR_S, 0, 16'hFFFF, 1, FWD_INV,
                64'hFFFF_FFFF_FFFF_FDFF, 0, 1, DAT_DATA_E, 63, DIR_P, 9, 16'h0000);
    coarse_case("GETX, last group", OP_GETX, 60, DIR_S, 0, 16'h8000, 1, FWD_INV,
                64'hE000_0000_0000_0000, 0, 1, DAT_DATA_E, 3, DIR_P, 60, 16'h0000);
    coarse_case("GETX, other groups", OP_GETX, 60, DIR_S, 0, 16'h0011, 1, FWD_INV,
                64'h0000_0000_000F_000F, 0, 1, DAT_DATA_E, 8, DIR_P, 60, 16'h0000);
    coarse_case("atomic from a marked agent", OP_ATOMIC, 5, DIR_S, 0, 16'h0002, 1, FWD_INV,
                64'h0000_0000_0000_00F0, 1, 0, DAT_DATA_S, 0, DIR_I, 0, 16'h0000);
    coarse_case("flush, every group", OP_FLUSH, 0, DIR_S, 0, 16'hFFFF, 1, FWD_INV,
                64'hFFFF_FFFF_FFFF_FFFF, 1, 0, DAT_DATA_S, 0, DIR_I, 0, 16'h0000);
    coarse_case("I/O write, two groups", OP_IO_WR_FULL, 0, DIR_S, 0, 16'h4002, 1, FWD_INV,
                64'h0F00_0000_0000_00F0, 1, 0, DAT_DATA_S, 0, DIR_I, 0, 16'h0000);
    coarse_case("GETS in I", OP_GETS, 5, DIR_I, 0, 16'h0000, 0, FWD_GETS, 0, 0, 1, DAT_DATA_E, 0,
                DIR_P, 5, 16'h0000);
    coarse_case("GET_INSTR in I", OP_GET_INSTR, 5, DIR_I, 0, 16'h0000, 0, FWD_GETS, 0, 0, 1,
                DAT_DATA_S, 0, DIR_S, 0, 16'h0002);
    coarse_case("GETS in S", OP_GETS, 5, DIR_S, 0, 16'h0008, 0, FWD_GETS, 0, 0, 1, DAT_DATA_S, 0,
                DIR_S, 0, 16'h000A);
    coarse_case("GET_INSTR in S, own group", OP_GET_INSTR, 63, DIR_S, 0, 16'h8000, 0, FWD_GETS, 0,
                0, 1, DAT_DATA_S, 0, DIR_S, 0, 16'h8000);
    coarse_case("GETS in P", OP_GETS, 5, DIR_P, 12, 16'h0000, 1, FWD_GETS, 64'h0000_0000_0000_1000,
                0, 0, DAT_DATA_S, 0, DIR_PS, 12, 16'h0002);
    coarse_case("GETS in P, owner's group", OP_GETS, 5, DIR_P, 4, 16'h0000, 1, FWD_GETS,
                64'h0000_0000_0000_0010, 0, 0, DAT_DATA_S, 0, DIR_PS, 4, 16'h0002);
    coarse_case("GETX in P", OP_GETX, 5, DIR_P, 47, 16'h0000, 1, FWD_GETX, 64'h0000_8000_0000_0000,
                0, 0, DAT_DATA_S, 0, DIR_P, 5, 16'h0000);
    coarse_resolve("ACCEPTS", OP_GETS, 5, 12, RSP_ACCEPTS, 16'h000A);
    coarse_resolve("PUTS", OP_GET_INSTR, 5, 12, RSP_PUTS, 16'h000A);
    coarse_resolve("EJECT", OP_GETS, 5, 12, RSP_EJECT, 16'h0002);
    coarse_resolve("PUTX", OP_GETS, 5, 12, RSP_PUTX, 16'h0002);
    coarse_resolve("ACCEPTS, one group", OP_GETS, 5, 4, RSP_ACCEPTS, 16'h0002);
    coarse_resolve("I/O read ACCEPTS", OP_IO_READ, 0, 62, RSP_ACCEPTS, 16'h8000);

    // Recovery: every group marked, RECALL to all 64 agents
    base_pass(PASS_LOOKUP, OP_GETS);
    pass.hint = '0;
    i_valid = 1'b1;
    hit = 1'b1;
    ue = 1'b1;
    entry_in = '0;
    #1;
    expect_eq(
        act.recover && act.fwd_valid && act.fwd_op == FWD_RECALL && act.fwd_to_home &&
              act.fwd_targets == 64'hFFFF_FFFF_FFFF_FFFF &&
              act.reply_from == 64'hFFFF_FFFF_FFFF_FFFF && entry_we &&
              entry_out.state == DIR_S && entry_out.sharers == 16'hFFFF && entry_out.recover,
        "recovery of an uncorrectable entry", ROW_RECOVERY);
  endtask

  initial begin
    int unsigned seed;
    int missing;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (row_hits[i]) row_hits[i] = 0;
    foreach (stash_hits[i]) stash_hits[i] = 0;

    i_valid = 1'b0;
    pass = '0;
    hit = 1'b0;
    ue = 1'b0;
    entry_in = '0;
    stash_en = 1'b0;
    stash_mask = '1;
    apply_and_check();

    if (COARSE) run_coarse_cases();
    run_lookups();
    run_resolves();
    run_atomic_recovery();
    run_stash();
    run_random(200000);

    // Every row of the table must have been seen
    missing = 0;
    // A coarse build never answers an UPGRADE in S with UPG_ACK
    for (int r = 0; r < ROW_COUNT; r++) begin
      bit possible;
      possible = (r != (COARSE ? ROW_S_UPG_SHARER : ROW_S_UPG_MARKED));
      if (possible && row_hits[r] == 0) begin
        missing++;
        $display("ERROR row %s never exercised", row_e'(r));
      end
      if (!possible && row_hits[r] != 0) begin
        missing++;
        $display("ERROR row %s exercised in this build", row_e'(r));
      end
    end
    for (int r = 1; r < SR_COUNT; r++) begin
      // Only a reduced build has mask bits of absent agents, and a build of
      // 64 agents has no target outside it
      if (stash_hits[r] == 0 && !(r == SR_REFUSED_ABSENT_MASKED_IN && AGENTS >= 16) &&
          !(r == SR_REFUSED_AGENT && AGENTS == 64)) begin
        missing++;
        $display("ERROR stashing row %s never exercised", stash_row_e'(r));
      end
    end
    if (refused_at_lookup == 0 || refused_at_resolve == 0) begin
      missing++;
      $display("ERROR refusals at look-up %0d, at RESOLVE %0d", refused_at_lookup,
               refused_at_resolve);
    end
    $display("%0d rows, %0d stashing rows, %0d checks", ROW_COUNT, SR_COUNT - 1, checks);
    for (int r = 1; r < SR_COUNT; r++) $display("  %s %0d", stash_row_e'(r), stash_hits[r]);
    if (errors == 0 && missing == 0) begin
      $display("TEST unit_proto PASS (%0d checks, seed %0d)", checks, seed);
    end else begin
      $display("TEST unit_proto FAIL (%0d errors, %0d rows missing, seed %0d)", errors, missing,
               seed);
    end
    $finish;
  end

endmodule
