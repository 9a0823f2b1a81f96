// Cover points on the ports of pvh_top and the wires between its units
module hn_cover
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Agent channels
    input logic i_req_valid,
    input logic o_req_ready,
    input req_msg_t i_req,
    input logic o_fwd_valid,
    input logic i_fwd_ready,
    input fwd_msg_t o_fwd,
    input logic o_rsp_out_valid,
    input logic i_rsp_out_ready,
    input rsp_msg_t o_rsp_out,
    input logic i_rsp_in_valid,
    input rsp_msg_t i_rsp_in,
    input logic o_dat_out_valid,
    input logic i_dat_out_ready,
    input dat_msg_t o_dat_out,
    input logic i_dat_in_valid,
    input dat_msg_t i_dat_in,
    input logic rsp_in_fire,
    input logic dat_in_fire,

    // Memory master
    input logic o_m_awvalid,
    input logic i_m_awready,
    input logic o_m_wvalid,
    input logic i_m_wready,
    input logic o_m_arvalid,
    input logic i_m_arready,
    input logic i_m_rvalid,
    input logic o_m_rready,
    input logic i_m_rlast,
    input logic i_m_bvalid,
    input logic o_m_bready,

    // I/O slave
    input logic i_s_awvalid,
    input logic o_s_awready,
    input logic [IO_ID_W-1:0] i_s_awid,
    input axi_addr_t i_s_awaddr,
    input logic [IO_AWUSER_W-1:0] i_s_awuser,
    input logic i_s_wvalid,
    input logic o_s_bvalid,
    input logic i_s_bready,
    input logic [IO_ID_W-1:0] o_s_bid,
    input logic i_s_arvalid,
    input logic o_s_arready,
    input logic [IO_ID_W-1:0] i_s_arid,
    input axi_addr_t i_s_araddr,
    input logic o_s_rvalid,
    input logic i_s_rready,
    input logic [IO_ID_W-1:0] o_s_rid,
    input logic o_s_rlast,

    // APB
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [31:0] o_prdata,
    input logic o_pready,
    input logic o_pslverr,

    // D3 decision and the transition engine
    input logic proto_valid,
    input pass_t proto_pass,
    input logic proto_hit,
    input dir_entry_t proto_entry_in,
    input logic proto_ue,
    input dir_entry_t proto_entry_out,
    input logic proto_we,
    input act_t act,

    // Trackers, wake-ups and directory memory
    input logic alloc_valid,
    input trk_req_t alloc,
    input trk_t alloc_trk,
    input logic free_valid,
    input trk_t free_trk,
    input logic vcrd_free,
    input logic post_valid,
    input err_cnt_t [ERR_SRCS-1:0] err_cnt
);

  // ---------------------------------------------------------------------
  // Rows of the transition tables
  // ---------------------------------------------------------------------
  typedef enum int {
    ROW_NONE,
    ROW_I_GETS,
    ROW_I_GET_INSTR,
    ROW_I_GETX,
    ROW_I_UPGRADE,
    ROW_S_GETS,
    ROW_S_GET_INSTR,
    ROW_S_GETX,
    ROW_S_UPGRADE_SHARER,
    ROW_S_UPGRADE_LOST,
    ROW_P_GETS,
    ROW_P_GET_INSTR,
    ROW_P_GETX,
    ROW_P_UPGRADE,
    ROW_P_OWNER_READ,
    ROW_P_OWNER_WRITE,
    ROW_P_PUTX_OWNER,
    ROW_P_EJECT_OWNER,
    ROW_PUTX_OTHER,
    ROW_EJECT_OTHER,
    ROW_ATOMIC_I,
    ROW_ATOMIC_S,
    ROW_ATOMIC_P,
    ROW_ATOMIC_P_OWNER,
    ROW_IO_READ_I,
    ROW_IO_READ_S,
    ROW_IO_READ_P,
    ROW_IO_WR_FULL_I,
    ROW_IO_WR_FULL_S,
    ROW_IO_WR_FULL_P,
    ROW_IO_WR_PART_I,
    ROW_IO_WR_PART_S,
    ROW_IO_WR_PART_P,
    ROW_FLUSH_I,
    ROW_FLUSH_S,
    ROW_FLUSH_P,
    ROW_INVAL_I,
    ROW_INVAL_S,
    ROW_INVAL_P,
    ROW_RECOVER_PS,
    ROW_RECOVER_BIT,
    ROW_RECOVER_UE,
    ROW_RECOVER_OP,
    ROW_BAD_ADDR
  } lookup_row_e;

  typedef enum int {
    RES_NONE,
    RES_IO_WR_FULL_RECALL,
    RES_IO_WR_FULL_ACKS,
    RES_IO_WR_PART_RECALL_DIRTY,
    RES_IO_WR_PART_RECALL_CLEAN,
    RES_IO_WR_PART_ACKS,
    RES_ATOMIC_RECALL_DIRTY,
    RES_ATOMIC_RECALL_CLEAN,
    RES_ATOMIC_ACKS,
    RES_FLUSH_RECALL_DIRTY,
    RES_FLUSH_RECALL_CLEAN,
    RES_FLUSH_ACKS,
    RES_INVAL_RECALL,
    RES_INVAL_ACKS,
    RES_RECOVER_DIRTY,
    RES_RECOVER_CLEAN,
    RES_ERROR
  } resolve_row_e;

  function automatic lookup_row_e state_row(dir_state_e state, lookup_row_e row_i,
                                            lookup_row_e row_s, lookup_row_e row_p);
    case (state)
      DIR_I: return row_i;
      DIR_S: return row_s;
      default: return row_p;
    endcase
  endfunction

  function automatic lookup_row_e lookup_row(pass_t pass, dir_entry_t entry, logic ue);
    logic owner;
    logic sharer;
    logic in_p;
    owner = (entry.state == DIR_P) && (entry.owner == pass.src);
    sharer = (sharer_agents(entry.sharers) & (agent_vec_t'(1) << pass.src)) != '0;
    in_p = (entry.state == DIR_P);

    if (pass.bad_addr) return ROW_BAD_ADDR;
    if (pass.op == OP_RECOVER) return ROW_RECOVER_OP;
    if (ue) return ROW_RECOVER_UE;
    if (entry.recover) return ROW_RECOVER_BIT;
    if (entry.state == DIR_PS) return ROW_RECOVER_PS;

    case (pass.op)
      OP_GETS:
      return (in_p && owner) ? ROW_P_OWNER_READ :
          state_row(entry.state, ROW_I_GETS, ROW_S_GETS, ROW_P_GETS);
      OP_GET_INSTR:
      return (in_p && owner) ? ROW_P_OWNER_READ :
          state_row(entry.state, ROW_I_GET_INSTR, ROW_S_GET_INSTR, ROW_P_GET_INSTR);
      OP_GETX:
      return (in_p && owner) ? ROW_P_OWNER_WRITE :
          state_row(entry.state, ROW_I_GETX, ROW_S_GETX, ROW_P_GETX);
      OP_UPGRADE:
      return (in_p && owner) ? ROW_P_OWNER_WRITE :
          state_row(entry.state, ROW_I_UPGRADE,
                    sharer ? ROW_S_UPGRADE_SHARER : ROW_S_UPGRADE_LOST, ROW_P_UPGRADE);
      OP_PUTX: return owner ? ROW_P_PUTX_OWNER : ROW_PUTX_OTHER;
      OP_EJECT: return owner ? ROW_P_EJECT_OWNER : ROW_EJECT_OTHER;
      OP_ATOMIC:
      return (in_p && owner) ? ROW_ATOMIC_P_OWNER :
          state_row(entry.state, ROW_ATOMIC_I, ROW_ATOMIC_S, ROW_ATOMIC_P);
      OP_IO_READ: return state_row(entry.state, ROW_IO_READ_I, ROW_IO_READ_S, ROW_IO_READ_P);
      OP_IO_WR_FULL:
      return state_row(entry.state, ROW_IO_WR_FULL_I, ROW_IO_WR_FULL_S, ROW_IO_WR_FULL_P);
      OP_IO_WR_PART:
      return state_row(entry.state, ROW_IO_WR_PART_I, ROW_IO_WR_PART_S, ROW_IO_WR_PART_P);
      OP_FLUSH: return state_row(entry.state, ROW_FLUSH_I, ROW_FLUSH_S, ROW_FLUSH_P);
      OP_INVAL: return state_row(entry.state, ROW_INVAL_I, ROW_INVAL_S, ROW_INVAL_P);
      default: return ROW_NONE;
    endcase
  endfunction

  function automatic resolve_row_e resolve_row(pass_t pass, logic error);
    logic recalled;
    recalled = (pass.reply == RSP_RECALL_ACK) || (pass.reply == RSP_RECALL_DATA);
    if (error) return RES_ERROR;
    if (pass.kind == PASS_RECOVER) return pass.reply_data ? RES_RECOVER_DIRTY : RES_RECOVER_CLEAN;
    case (pass.op)
      OP_IO_WR_FULL: return recalled ? RES_IO_WR_FULL_RECALL : RES_IO_WR_FULL_ACKS;
      OP_IO_WR_PART:
      return !recalled ? RES_IO_WR_PART_ACKS :
          pass.reply_data ? RES_IO_WR_PART_RECALL_DIRTY : RES_IO_WR_PART_RECALL_CLEAN;
      OP_ATOMIC:
      return !recalled ? RES_ATOMIC_ACKS :
          pass.reply_data ? RES_ATOMIC_RECALL_DIRTY : RES_ATOMIC_RECALL_CLEAN;
      OP_FLUSH:
      return !recalled ? RES_FLUSH_ACKS :
          pass.reply_data ? RES_FLUSH_RECALL_DIRTY : RES_FLUSH_RECALL_CLEAN;
      OP_INVAL: return recalled ? RES_INVAL_RECALL : RES_INVAL_ACKS;
      default: return RES_NONE;
    endcase
  endfunction

  // A decision that leaves D3 with its effect, not a park or a replay
  logic decided;
  assign decided = proto_valid && act.valid && !act.park && !act.replay;

  lookup_row_e lookup_now;
  resolve_row_e resolve_now;
  rsp_op_e owner_reply_now;
  trk_op_e owner_op_now;

  covergroup cg_lookup;
    cp_row: coverpoint lookup_now {
      bins i_gets = {ROW_I_GETS};
      bins i_get_instr = {ROW_I_GET_INSTR};
      bins i_getx = {ROW_I_GETX};
      bins i_upgrade = {ROW_I_UPGRADE};
      bins s_gets = {ROW_S_GETS};
      bins s_get_instr = {ROW_S_GET_INSTR};
      bins s_getx = {ROW_S_GETX};
      bins s_upgrade_sharer = {ROW_S_UPGRADE_SHARER};
      bins s_upgrade_lost = {ROW_S_UPGRADE_LOST};
      bins p_gets = {ROW_P_GETS};
      bins p_get_instr = {ROW_P_GET_INSTR};
      bins p_getx = {ROW_P_GETX};
      bins p_upgrade = {ROW_P_UPGRADE};
      bins p_owner_read_error = {ROW_P_OWNER_READ};
      bins p_owner_write_error = {ROW_P_OWNER_WRITE};
      bins p_putx_owner = {ROW_P_PUTX_OWNER};
      bins p_eject_owner = {ROW_P_EJECT_OWNER};
      bins putx_non_owner = {ROW_PUTX_OTHER};
      bins eject_non_owner = {ROW_EJECT_OTHER};
      bins atomic_i = {ROW_ATOMIC_I};
      bins atomic_s = {ROW_ATOMIC_S};
      bins atomic_p = {ROW_ATOMIC_P};
      bins atomic_p_owner = {ROW_ATOMIC_P_OWNER};
      bins io_read_i = {ROW_IO_READ_I};
      bins io_read_s = {ROW_IO_READ_S};
      bins io_read_p = {ROW_IO_READ_P};
      bins io_wr_full_i = {ROW_IO_WR_FULL_I};
      bins io_wr_full_s = {ROW_IO_WR_FULL_S};
      bins io_wr_full_p = {ROW_IO_WR_FULL_P};
      bins io_wr_part_i = {ROW_IO_WR_PART_I};
      bins io_wr_part_s = {ROW_IO_WR_PART_S};
      bins io_wr_part_p = {ROW_IO_WR_PART_P};
      bins flush_i = {ROW_FLUSH_I};
      bins flush_s = {ROW_FLUSH_S};
      bins flush_p = {ROW_FLUSH_P};
      bins inval_i = {ROW_INVAL_I};
      bins inval_s = {ROW_INVAL_S};
      bins inval_p = {ROW_INVAL_P};
      bins recover_ps_without_tracker = {ROW_RECOVER_PS};
      bins recover_bit = {ROW_RECOVER_BIT};
      bins recover_uncorrectable = {ROW_RECOVER_UE};
      bins recover_operation = {ROW_RECOVER_OP};
      bins bad_address_error = {ROW_BAD_ADDR};
    }
  endgroup

  // Owner replies that resolve a PS, against the request that forwarded
  covergroup cg_resolve_owner;
    cp_op: coverpoint owner_op_now {
      bins gets = {OP_GETS};
      bins get_instr = {OP_GET_INSTR};
      bins io_read = {OP_IO_READ};
    }
    cp_reply: coverpoint owner_reply_now {
      bins accepts = {RSP_ACCEPTS};
      bins puts = {RSP_PUTS};
      bins eject = {RSP_EJECT};
      bins putx = {RSP_PUTX};
    }
    x_op_reply: cross cp_op, cp_reply;
  endgroup

  covergroup cg_resolve_home;
    cp_row: coverpoint resolve_now {
      bins io_wr_full_recall = {RES_IO_WR_FULL_RECALL};
      bins io_wr_full_acks = {RES_IO_WR_FULL_ACKS};
      bins io_wr_part_recall_dirty = {RES_IO_WR_PART_RECALL_DIRTY};
      bins io_wr_part_recall_clean = {RES_IO_WR_PART_RECALL_CLEAN};
      bins io_wr_part_acks = {RES_IO_WR_PART_ACKS};
      bins atomic_recall_dirty = {RES_ATOMIC_RECALL_DIRTY};
      bins atomic_recall_clean = {RES_ATOMIC_RECALL_CLEAN};
      bins atomic_acks = {RES_ATOMIC_ACKS};
      bins flush_recall_dirty = {RES_FLUSH_RECALL_DIRTY};
      bins flush_recall_clean = {RES_FLUSH_RECALL_CLEAN};
      bins flush_acks = {RES_FLUSH_ACKS};
      bins inval_recall = {RES_INVAL_RECALL};
      bins inval_acks = {RES_INVAL_ACKS};
      bins recover_dirty = {RES_RECOVER_DIRTY};
      bins recover_clean = {RES_RECOVER_CLEAN};
      // A RESOLVE error needs a pass whose reply is none of the owner
      // replies, which the trackers' reply checks are meant to stop before
      // the pass, so it is not a goal here
      ignore_bins resolve_error = {RES_ERROR};
    }
  endgroup

  cg_lookup u_cg_lookup = new();
  cg_resolve_owner u_cg_resolve_owner = new();
  cg_resolve_home u_cg_resolve_home = new();

  always @(posedge i_clk) begin
    if (i_rst_n && decided) begin
      if (proto_pass.kind == PASS_LOOKUP) begin
        lookup_now = lookup_row(proto_pass, proto_entry_in, proto_ue);
        u_cg_lookup.sample();
      end else if (!act.error && (proto_pass.kind == PASS_RESOLVE) &&
                   ((proto_pass.op == OP_GETS) || (proto_pass.op == OP_GET_INSTR) ||
                    (proto_pass.op == OP_IO_READ))) begin
        owner_op_now = proto_pass.op;
        owner_reply_now = proto_pass.reply;
        u_cg_resolve_owner.sample();
      end else begin
        resolve_now = resolve_row(proto_pass, act.error);
        u_cg_resolve_home.sample();
      end
    end
  end

  // ---------------------------------------------------------------------
  // Owner replies against the forward and the requester's COMP_ACK
  // ---------------------------------------------------------------------
  typedef enum logic [1:0] {
    OWNER_FWD_NONE,
    OWNER_FWD_GETS,
    OWNER_FWD_GET_INSTR,
    OWNER_FWD_HOME
  } owner_fwd_e;

  owner_fwd_e owner_fwd_r[TRK_MAX];
  logic comp_ack_r[TRK_MAX];
  logic owner_replied_r[TRK_MAX];
  owner_fwd_e reply_fwd_now;
  logic reply_after_ack_now;

  covergroup cg_owner_reply;
    cp_reply: coverpoint owner_reply_now {
      bins accepts = {RSP_ACCEPTS};
      bins puts = {RSP_PUTS};
      bins eject = {RSP_EJECT};
      bins putx = {RSP_PUTX};
    }
    cp_forward: coverpoint reply_fwd_now {
      bins fwd_gets = {OWNER_FWD_GETS};
      bins fwd_get_instr = {OWNER_FWD_GET_INSTR};
    }
    cp_comp_ack: coverpoint reply_after_ack_now {
      bins before_comp_ack = {1'b0};
      bins after_comp_ack = {1'b1};
    }
    x_reply_forward_ack: cross cp_reply, cp_forward, cp_comp_ack;
  endgroup

  cg_owner_reply u_cg_owner_reply = new();

  logic early_owner_data;

  always @(posedge i_clk) begin
    early_owner_data = 1'b0;
    if (!i_rst_n) begin
      for (int t = 0; t < TRK_MAX; t++) begin
        owner_fwd_r[t] = OWNER_FWD_NONE;
        comp_ack_r[t] = 1'b0;
        owner_replied_r[t] = 1'b0;
      end
    end else begin
      if (rsp_in_fire) begin
        if (i_rsp_in.op == RSP_COMP_ACK) begin
          comp_ack_r[i_rsp_in.trk] = 1'b1;
        end
        if (((i_rsp_in.op == RSP_ACCEPTS) || (i_rsp_in.op == RSP_PUTS) ||
             (i_rsp_in.op == RSP_EJECT) || (i_rsp_in.op == RSP_PUTX)) &&
            (owner_fwd_r[i_rsp_in.trk] != OWNER_FWD_NONE)) begin
          owner_reply_now = i_rsp_in.op;
          reply_fwd_now = owner_fwd_r[i_rsp_in.trk];
          reply_after_ack_now = comp_ack_r[i_rsp_in.trk];
          owner_replied_r[i_rsp_in.trk] = 1'b1;
          if (reply_fwd_now != OWNER_FWD_HOME) u_cg_owner_reply.sample();
        end
      end

      if (dat_in_fire && (i_dat_in.op == DAT_WB_DATA) &&
          (owner_fwd_r[i_dat_in.trk] != OWNER_FWD_NONE) && !owner_replied_r[i_dat_in.trk]) begin
        early_owner_data = 1'b1;
      end

      if (act.valid && act.fwd_valid && !act.park && !act.replay &&
          ((act.fwd_op == FWD_GETS) || (act.fwd_op == FWD_GET_INSTR))) begin
        owner_fwd_r[act.trk] = act.fwd_to_home ? OWNER_FWD_HOME :
            (act.fwd_op == FWD_GETS) ? OWNER_FWD_GETS : OWNER_FWD_GET_INSTR;
        comp_ack_r[act.trk] = 1'b0;
        owner_replied_r[act.trk] = 1'b0;
      end
    end
  end

  c_early_owner_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) early_owner_data);

  // ---------------------------------------------------------------------
  // Evictions crossing forwards
  // ---------------------------------------------------------------------
  // A crossing is either order at the ports: the forward goes out while the
  // eviction waits for its WB_ACK or DBID, or the eviction comes in while
  // the forward's tracker is still active.
  typedef struct packed {
    req_op_e    op;
    line_addr_t addr;
  } eviction_t;

  eviction_t evictions[int];
  fwd_msg_t open_fwd_r[TRK_MAX];
  logic open_fwd_valid_r[TRK_MAX];
  req_op_e crossing_evict_now;
  fwd_op_e crossing_fwd_now;

  covergroup cg_crossing;
    cp_eviction: coverpoint crossing_evict_now {
      bins putx = {REQ_PUTX};
      bins eject = {REQ_EJECT};
    }
    cp_forward: coverpoint crossing_fwd_now {
      bins fwd_gets = {FWD_GETS};
      bins fwd_getx = {FWD_GETX};
    }
    x_eviction_forward: cross cp_eviction, cp_forward;
  endgroup

  cg_crossing u_cg_crossing = new();

  function automatic int eviction_key(agent_t src, txn_t txn);
    return (int'(src) << TXN_W) | int'(txn);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      evictions.delete();
      for (int t = 0; t < TRK_MAX; t++) open_fwd_valid_r[t] = 1'b0;
    end else begin
      if (free_valid) open_fwd_valid_r[free_trk] = 1'b0;
      if (o_fwd_valid && i_fwd_ready && !o_fwd.to_home &&
          ((o_fwd.op == FWD_GETS) || (o_fwd.op == FWD_GETX))) begin
        foreach (evictions[key]) begin
          if (o_fwd.targets[key>>TXN_W] && (evictions[key].addr == o_fwd.addr)) begin
            crossing_evict_now = evictions[key].op;
            crossing_fwd_now = o_fwd.op;
            u_cg_crossing.sample();
          end
        end
      end
      if (o_rsp_out_valid && i_rsp_out_ready &&
          ((o_rsp_out.op == RSP_WB_ACK) || (o_rsp_out.op == RSP_DBID))) begin
        evictions.delete(eviction_key(o_rsp_out.dst, o_rsp_out.txn));
      end
      if (i_req_valid && o_req_ready && ((i_req.op == REQ_PUTX) || (i_req.op == REQ_EJECT))) begin
        evictions[eviction_key(i_req.src, i_req.txn)] = '{op: i_req.op, addr: i_req.addr};
        for (int t = 0; t < TRK_MAX; t++) begin
          if (open_fwd_valid_r[t] && open_fwd_r[t].targets[i_req.src] &&
              (open_fwd_r[t].addr == i_req.addr)) begin
            crossing_evict_now = i_req.op;
            crossing_fwd_now = open_fwd_r[t].op;
            u_cg_crossing.sample();
          end
        end
      end
      if (o_fwd_valid && i_fwd_ready && !o_fwd.to_home &&
          ((o_fwd.op == FWD_GETS) || (o_fwd.op == FWD_GETX))) begin
        open_fwd_r[o_fwd.trk] = o_fwd;
        open_fwd_valid_r[o_fwd.trk] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Line history: PS lines, owners made by FWD_GETX, chains
  // ---------------------------------------------------------------------
  // The home can't see the dirty flag of OWNER_DATA, which goes from agent
  // to agent, so we cover a line taken by FWD_GETX and later written back
  // by its new owner with PUTX.
  logic ps_line[line_addr_t];
  agent_t getx_owner[line_addr_t];
  int unsigned chain_len[line_addr_t];
  line_addr_t trk_line_r[TRK_MAX];
  logic trk_busy_r[TRK_MAX];
  logic atomic_to_ps;
  logic fwd_getx_then_putx;
  int unsigned chain_depth_now;

  covergroup cg_chain;
    cp_depth: coverpoint chain_depth_now {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four_to_seven = {[4 : 7]};
      bins eight_or_more = {[8 : TRK_MAX]};
    }
  endgroup

  cg_chain u_cg_chain = new();

  always @(posedge i_clk) begin
    atomic_to_ps = 1'b0;
    fwd_getx_then_putx = 1'b0;
    if (!i_rst_n) begin
      ps_line.delete();
      getx_owner.delete();
      chain_len.delete();
      for (int t = 0; t < TRK_MAX; t++) trk_busy_r[t] = 1'b0;
    end else begin
      // Atomic requests arriving while their line is in PS
      if (i_req_valid && o_req_ready && (i_req.op == REQ_ATOMIC) && ps_line.exists(i_req.addr)) begin
        atomic_to_ps = 1'b1;
      end

      // Entry writes
      if (proto_we) begin
        if (proto_entry_out.state == DIR_PS) ps_line[proto_pass.addr] = 1'b1;
        else ps_line.delete(proto_pass.addr);
      end

      // New owners by forwarded GETX, and their write-backs
      if (decided && (proto_pass.kind == PASS_LOOKUP)) begin
        if (act.fwd_valid && (act.fwd_op == FWD_GETX)) begin
          getx_owner[proto_pass.addr] = proto_pass.src;
        end else if ((proto_pass.op == OP_PUTX) && (proto_entry_in.state == DIR_P) &&
                     (proto_entry_in.owner == proto_pass.src) &&
                     getx_owner.exists(proto_pass.addr) &&
                     (getx_owner[proto_pass.addr] == proto_pass.src)) begin
          fwd_getx_then_putx = 1'b1;
          getx_owner.delete(proto_pass.addr);
        end else if (proto_we) begin
          getx_owner.delete(proto_pass.addr);
        end
      end

      // Trackers per line, freed before allocated in one cycle
      if (free_valid && trk_busy_r[free_trk]) begin
        trk_busy_r[free_trk] = 1'b0;
        if (chain_len.exists(trk_line_r[free_trk])) begin
          chain_len[trk_line_r[free_trk]] = chain_len[trk_line_r[free_trk]] - 1;
          if (chain_len[trk_line_r[free_trk]] == 0) chain_len.delete(trk_line_r[free_trk]);
        end
      end
      if (alloc_valid) begin
        chain_depth_now = chain_len.exists(alloc.addr) ? chain_len[alloc.addr] + 1 : 1;
        chain_len[alloc.addr] = chain_depth_now;
        trk_line_r[alloc_trk] = alloc.addr;
        trk_busy_r[alloc_trk] = 1'b1;
        u_cg_chain.sample();
      end
    end
  end

  c_atomic_to_ps_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) atomic_to_ps);

  c_fwd_getx_owner_evicts_with_putx :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fwd_getx_then_putx);

  // ---------------------------------------------------------------------
  // Multicast invalidations split for lack of credits
  // ---------------------------------------------------------------------
  agent_vec_t inv_left_r[TRK_MAX];
  logic inv_split;

  always @(posedge i_clk) begin
    inv_split = 1'b0;
    if (!i_rst_n) begin
      for (int t = 0; t < TRK_MAX; t++) inv_left_r[t] = '0;
    end else begin
      if (o_fwd_valid && i_fwd_ready && (o_fwd.op == FWD_INV)) begin
        if (o_fwd.targets != inv_left_r[o_fwd.trk]) inv_split = 1'b1;
        inv_left_r[o_fwd.trk] = inv_left_r[o_fwd.trk] & ~o_fwd.targets;
      end
      if (decided && act.fwd_valid && (act.fwd_op == FWD_INV)) begin
        inv_left_r[act.trk] = act.fwd_targets;
      end
    end
  end

  c_inv_multicast_split :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inv_split);

  // ---------------------------------------------------------------------
  // RETRY and CRD_GRANT
  // ---------------------------------------------------------------------
  rsp_op_e credit_op_now;
  logic [2:0] credit_class_now;

  covergroup cg_credit;
    cp_op: coverpoint credit_op_now {
      bins retry = {RSP_RETRY};
      bins crd_grant = {RSP_CRD_GRANT};
    }
    cp_class: coverpoint credit_class_now {
      bins class0 = {0};
      bins class1 = {1};
      bins class2 = {2};
      bins atomic = {4};
    }
    x_op_class: cross cp_op, cp_class;
  endgroup

  cg_credit u_cg_credit = new();

  always @(posedge i_clk) begin
    if (i_rst_n && o_rsp_out_valid && i_rsp_out_ready &&
        ((o_rsp_out.op == RSP_RETRY) || (o_rsp_out.op == RSP_CRD_GRANT))) begin
      credit_op_now = o_rsp_out.op;
      credit_class_now = o_rsp_out.amo ? 3'd4 : {1'b0, o_rsp_out.qos};
      u_cg_credit.sample();
    end
  end

  // ---------------------------------------------------------------------
  // Directory cache: parks, replays, posted writes
  // ---------------------------------------------------------------------
  logic vcrd_parked_r[TRK_MAX];
  logic vcrd_wake;

  always @(posedge i_clk) begin
    vcrd_wake = 1'b0;
    if (!i_rst_n) begin
      for (int t = 0; t < TRK_MAX; t++) vcrd_parked_r[t] = 1'b0;
    end else begin
      if (vcrd_free) begin
        for (int t = 0; t < TRK_MAX; t++) vcrd_wake = vcrd_wake || vcrd_parked_r[t];
      end
      if (act.valid) begin
        vcrd_parked_r[act.trk] = act.park && (act.park_on == PARK_VCRD);
      end
    end
  end

  c_park_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  act.valid && act.park && (act.park_on == PARK_FILL));

  c_park_way :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  act.valid && act.park && (act.park_on == PARK_WAY));

  c_park_vcrd :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  act.valid && act.park && (act.park_on == PARK_VCRD));

  c_replay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) act.valid && act.replay);

  c_vcrd_wakes_parked_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) vcrd_wake);

  c_post_entry_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) post_valid);

  // A block evicted while a tracker holds one of its lines
  c_resolve_posts :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  post_valid && (proto_pass.kind == PASS_RESOLVE));

  // ---------------------------------------------------------------------
  // Back-pressure: valid held with ready low
  // ---------------------------------------------------------------------
  c_stall_fwd :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  o_fwd_valid && !i_fwd_ready ##1 o_fwd_valid);

  c_stall_rsp_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  o_rsp_out_valid && !i_rsp_out_ready ##1 o_rsp_out_valid);

  c_stall_dat_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  o_dat_out_valid && !i_dat_out_ready ##1 o_dat_out_valid);

  c_stall_mem_aw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  o_m_awvalid && !i_m_awready ##1 o_m_awvalid);

  c_stall_mem_w :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  o_m_wvalid && !i_m_wready ##1 o_m_wvalid);

  c_stall_mem_ar :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  o_m_arvalid && !i_m_arready ##1 o_m_arvalid);

  c_stall_io_r :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  o_s_rvalid && !i_s_rready ##1 o_s_rvalid);

  c_stall_io_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  o_s_bvalid && !i_s_bready ##1 o_s_bvalid);

  // ---------------------------------------------------------------------
  // I/O ordering per ID on one line
  // ---------------------------------------------------------------------
  typedef struct packed {
    logic [IO_ID_W-1:0] id;
    line_addr_t         line;
    logic               write;
  } io_op_t;

  io_op_t io_open[$];
  logic io_same_id;
  logic io_mixed_id;
  logic io_reads_open;
  logic io_writes_open;

  function automatic void io_close(logic [IO_ID_W-1:0] id, logic write);
    foreach (io_open[i]) begin
      if ((io_open[i].id == id) && (io_open[i].write == write)) begin
        io_open.delete(i);
        return;
      end
    end
  endfunction

  // Two writes and a read open on one line, of one ID or of several
  function automatic void io_check(line_addr_t line, logic [IO_ID_W-1:0] id);
    int unsigned writes_same;
    int unsigned reads_same;
    int unsigned writes_all;
    int unsigned reads_all;
    logic other_id;
    writes_same = 0;
    reads_same = 0;
    writes_all = 0;
    reads_all = 0;
    other_id = 1'b0;
    foreach (io_open[i]) begin
      if (io_open[i].line == line) begin
        if (io_open[i].id == id) begin
          writes_same += io_open[i].write ? 1 : 0;
          reads_same += io_open[i].write ? 0 : 1;
        end else begin
          other_id = 1'b1;
        end
        writes_all += io_open[i].write ? 1 : 0;
        reads_all += io_open[i].write ? 0 : 1;
      end
    end
    if ((writes_same >= 2) && (reads_same >= 1)) io_same_id = 1'b1;
    if (other_id && (writes_all >= 2) && (reads_all >= 1)) io_mixed_id = 1'b1;
  endfunction

  always @(posedge i_clk) begin
    io_same_id  = 1'b0;
    io_mixed_id = 1'b0;
    if (!i_rst_n) begin
      io_open.delete();
    end else begin
      if (o_s_bvalid && i_s_bready) io_close(o_s_bid, 1'b1);
      if (o_s_rvalid && i_s_rready && o_s_rlast) io_close(o_s_rid, 1'b0);
      if (i_s_awvalid && o_s_awready) begin
        io_open.push_back('{id: i_s_awid, line: line_addr_t'(i_s_awaddr >> 6), write: 1'b1});
        io_check(line_addr_t'(i_s_awaddr >> 6), i_s_awid);
      end
      if (i_s_arvalid && o_s_arready) begin
        io_open.push_back('{id: i_s_arid, line: line_addr_t'(i_s_araddr >> 6), write: 1'b0});
        io_check(line_addr_t'(i_s_araddr >> 6), i_s_arid);
      end
    end
    io_reads_open  = 1'b0;
    io_writes_open = 1'b0;
    foreach (io_open[i]) begin
      if (io_open[i].write) io_writes_open = 1'b1;
      else io_reads_open = 1'b1;
    end
  end

  c_io_two_writes_read_one_id :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) io_same_id);

  c_io_two_writes_read_mixed_ids :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) io_mixed_id);

  // ---------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------
  err_type_e err_kind_now;

  covergroup cg_error;
    cp_kind: coverpoint err_kind_now {
      bins corrected = {ERR_CORRECTED};
      bins uncorrectable = {ERR_UNCORR};
      bins fatal = {ERR_FATAL};
      bins poison = {ERR_POISON};
      bins memory = {ERR_MEMORY};
      bins protocol = {ERR_PROTOCOL};
      bins timeout = {ERR_TIMEOUT};
    }
  endgroup

  cg_error u_cg_error = new();

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int s = 0; s < ERR_SRCS; s++) begin
        for (int t = 0; t < ERR_TYPES; t++) begin
          if (err_cnt[s][t] != '0) begin
            err_kind_now = err_type_e'(t);
            u_cg_error.sample();
          end
        end
      end
    end
  end

  // Seen by software: the overflow flag of ERR_FIRST and a saturated count
  logic apb_read;
  assign apb_read = i_psel && i_penable && !i_pwrite && o_pready;

  c_err_first_overflow_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  apb_read && (i_paddr == REG_ERR_FIRST) && o_prdata[9]);

  c_err_count_saturated_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  apb_read && (i_paddr >= REG_ERR_COUNT0) &&
                  (i_paddr < REG_ERR_COUNT0 + APB_ADDR_W'(4 * ERR_TYPES)) && (o_prdata == '1));

  // ---------------------------------------------------------------------
  // Stashing, from the ports alone
  // ---------------------------------------------------------------------
  // The registers follow the APB writes. A stashing write is open from its
  // AW until the target's answer (the oldest open one naming that agent),
  // and remembers a RECALL of its line to its own target. An agent's
  // request stays outstanding from its REQ to its COMP_ACK, WB_ACK, ERROR
  // or, for a PUTX, its DBID; a RETRY leaves it outstanding.
  typedef enum int {
    HINT_TAKEN,
    HINT_DISABLED,
    HINT_OUT_OF_RANGE,
    HINT_MASKED
  } hint_e;

  typedef struct packed {
    line_addr_t addr;
    agent_t     target;
    logic       recalled;
  } stash_open_t;

  typedef struct packed {
    req_op_e    op;
    line_addr_t addr;
  } agent_req_t;

  localparam int STASH_OPEN_MAX = 64;

  logic stash_en_r;
  logic [AGENTS_MAX-1:0] stash_mask_r;
  stash_open_t stash_open_q[$];
  agent_req_t agent_req[int];
  int trk_req_key[TRK_MAX];
  hint_e hint_now;
  logic stash_to_busy_target;
  logic stash_after_own_recall;

  covergroup cg_stash_hint;
    cp_hint: coverpoint hint_now {
      bins taken = {HINT_TAKEN};
      bins refused_disabled = {HINT_DISABLED};
      bins refused_out_of_range = {HINT_OUT_OF_RANGE};
      bins refused_masked = {HINT_MASKED};
    }
  endgroup

  cg_stash_hint u_cg_stash_hint = new();

  function automatic int agent_req_key(agent_t src, txn_t txn);
    return (int'(src) << TXN_W) | int'(txn);
  endfunction

  always @(posedge i_clk) begin
    stash_to_busy_target = 1'b0;
    stash_after_own_recall = 1'b0;
    if (!i_rst_n) begin
      stash_en_r = 1'b0;
      stash_mask_r = '1;
      stash_open_q.delete();
      agent_req.delete();
      for (int t = 0; t < TRK_MAX; t++) trk_req_key[t] = -1;
    end else begin
      if (i_psel && i_penable && i_pwrite && o_pready && !o_pslverr) begin
        if (i_paddr == REG_STASH_CTRL) stash_en_r = i_pwdata[0];
        if (i_paddr == REG_STASH_MASK) stash_mask_r[31:0] = i_pwdata;
        if (i_paddr == REG_STASH_MASK_HI) stash_mask_r[63:32] = i_pwdata;
      end

      if (i_s_awvalid && o_s_awready && i_s_awuser[IO_AWUSER_W-1]) begin
        stash_hint_t hint;
        hint = stash_hint_t'(i_s_awuser);
        if (!stash_en_r) hint_now = HINT_DISABLED;
        else if (int'(hint.target) >= AGENTS) hint_now = HINT_OUT_OF_RANGE;
        else if (!stash_mask_r[hint.target]) hint_now = HINT_MASKED;
        else hint_now = HINT_TAKEN;
        u_cg_stash_hint.sample();
        if (hint_now == HINT_TAKEN) begin
          if (stash_open_q.size() == STASH_OPEN_MAX) void'(stash_open_q.pop_front());
          stash_open_q.push_back('{addr: i_s_awaddr[AXI_ADDR_W-1:6], target: agent_t'(hint.target),
                                   recalled: 1'b0});
        end
      end

      // Requests outstanding per agent
      if (i_req_valid && o_req_ready) begin
        agent_req[agent_req_key(i_req.src, i_req.txn)] = '{op: i_req.op, addr: i_req.addr};
      end
      if (o_rsp_out_valid && i_rsp_out_ready) begin
        int key;
        key = agent_req_key(o_rsp_out.dst, o_rsp_out.txn);
        if ((o_rsp_out.op == RSP_WB_ACK) || (o_rsp_out.op == RSP_ERROR)) agent_req.delete(key);
        if ((o_rsp_out.op == RSP_DBID) && agent_req.exists(key) &&
            (agent_req[key].op == REQ_PUTX)) begin
          agent_req.delete(key);
        end else if ((o_rsp_out.op == RSP_DBID) || (o_rsp_out.op == RSP_UPG_ACK)) begin
          trk_req_key[o_rsp_out.trk] = key;
        end
      end
      if (o_dat_out_valid && i_dat_out_ready && (o_dat_out.op != DAT_DATA_STASH)) begin
        trk_req_key[o_dat_out.trk] = agent_req_key(o_dat_out.dst, o_dat_out.txn);
      end
      if (o_fwd_valid && i_fwd_ready && !o_fwd.to_home) begin
        trk_req_key[o_fwd.trk] = agent_req_key(o_fwd.requester, o_fwd.txn);
      end
      if (rsp_in_fire && (i_rsp_in.op == RSP_COMP_ACK) && (trk_req_key[i_rsp_in.trk] >= 0)) begin
        agent_req.delete(trk_req_key[i_rsp_in.trk]);
      end

      // A RECALL of an open stashing write's line to its own target
      if (o_fwd_valid && i_fwd_ready && o_fwd.to_home && (o_fwd.op == FWD_RECALL)) begin
        foreach (stash_open_q[i]) begin
          if ((stash_open_q[i].addr == o_fwd.addr) && o_fwd.targets[stash_open_q[i].target]) begin
            stash_open_q[i].recalled = 1'b1;
          end
        end
      end

      // DATA_STASH to an agent with a request out for the line, or to the
      // agent the write recalled
      if (o_dat_out_valid && i_dat_out_ready && (o_dat_out.op == DAT_DATA_STASH) &&
          !o_dat_out.beat) begin
        foreach (stash_open_q[i]) begin
          if (stash_open_q[i].target == o_dat_out.dst) begin
            if (stash_open_q[i].recalled) stash_after_own_recall = 1'b1;
            foreach (agent_req[key]) begin
              if (((key >> TXN_W) == int'(o_dat_out.dst)) &&
                  (agent_req[key].addr == stash_open_q[i].addr)) begin
                stash_to_busy_target = 1'b1;
              end
            end
          end
        end
      end

      if (rsp_in_fire && ((i_rsp_in.op == RSP_STASH_KEPT) || (i_rsp_in.op == RSP_STASH_DROPPED))) begin
        for (int i = 0; i < stash_open_q.size(); i++) begin
          if (stash_open_q[i].target == i_rsp_in.src) begin
            stash_open_q.delete(i);
            break;
          end
        end
      end
    end
  end

  c_stash_data_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  o_dat_out_valid && i_dat_out_ready && (o_dat_out.op == DAT_DATA_STASH) &&
                  o_dat_out.beat);

  c_stash_kept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  rsp_in_fire && (i_rsp_in.op == RSP_STASH_KEPT));

  c_stash_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  rsp_in_fire && (i_rsp_in.op == RSP_STASH_DROPPED));

  c_stash_target_request_outstanding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stash_to_busy_target);

  c_stash_after_recall_from_target :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stash_after_own_recall);

  // ---------------------------------------------------------------------
  // Reset with a transfer on each channel
  // ---------------------------------------------------------------------
  // The testbench drops its valids in the cycle it asserts reset, so a
  // transfer counts as in flight when its valid was high in the cycle
  // before, or for AXI while a read or write is open.
  typedef enum int {
    CH_REQ,
    CH_FWD,
    CH_RSP_OUT,
    CH_RSP_IN,
    CH_DAT_OUT,
    CH_DAT_IN,
    CH_MEM_AR,
    CH_MEM_AW,
    CH_MEM_W,
    CH_MEM_R,
    CH_MEM_B,
    CH_IO_AW,
    CH_IO_W,
    CH_IO_AR,
    CH_IO_R,
    CH_IO_B,
    CHANNELS
  } channel_e;

  logic [CHANNELS-1:0] busy;
  logic [CHANNELS-1:0] busy_r;
  logic rst_n_r;
  logic reset_edge;
  int mem_reads_open;
  int mem_writes_open;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_reads_open  <= 0;
      mem_writes_open <= 0;
    end else begin
      mem_reads_open <= mem_reads_open + ((o_m_arvalid && i_m_arready) ? 1 : 0) -
          ((i_m_rvalid && o_m_rready && i_m_rlast) ? 1 : 0);
      mem_writes_open <= mem_writes_open + ((o_m_awvalid && i_m_awready) ? 1 : 0) -
          ((i_m_bvalid && o_m_bready) ? 1 : 0);
    end
  end

  always_comb begin
    busy = '0;
    busy[CH_REQ] = i_req_valid;
    busy[CH_FWD] = o_fwd_valid;
    busy[CH_RSP_OUT] = o_rsp_out_valid;
    busy[CH_RSP_IN] = i_rsp_in_valid;
    busy[CH_DAT_OUT] = o_dat_out_valid;
    busy[CH_DAT_IN] = i_dat_in_valid;
    busy[CH_MEM_AR] = o_m_arvalid;
    busy[CH_MEM_AW] = o_m_awvalid;
    busy[CH_MEM_W] = o_m_wvalid;
    busy[CH_MEM_R] = i_m_rvalid || (mem_reads_open > 0);
    busy[CH_MEM_B] = i_m_bvalid || (mem_writes_open > 0);
    busy[CH_IO_AW] = i_s_awvalid;
    busy[CH_IO_W] = i_s_wvalid;
    busy[CH_IO_AR] = i_s_arvalid;
    busy[CH_IO_R] = o_s_rvalid || io_reads_open;
    busy[CH_IO_B] = o_s_bvalid || io_writes_open;
  end

  always @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
    busy_r  <= busy;
  end

  assign reset_edge = !i_rst_n && rst_n_r;

  c_reset_req : cover property (@(posedge i_clk) reset_edge && busy_r[CH_REQ]);
  c_reset_fwd : cover property (@(posedge i_clk) reset_edge && busy_r[CH_FWD]);
  c_reset_rsp_out : cover property (@(posedge i_clk) reset_edge && busy_r[CH_RSP_OUT]);
  c_reset_rsp_in : cover property (@(posedge i_clk) reset_edge && busy_r[CH_RSP_IN]);
  c_reset_dat_out : cover property (@(posedge i_clk) reset_edge && busy_r[CH_DAT_OUT]);
  c_reset_dat_in : cover property (@(posedge i_clk) reset_edge && busy_r[CH_DAT_IN]);
  c_reset_mem_ar : cover property (@(posedge i_clk) reset_edge && busy_r[CH_MEM_AR]);
  c_reset_mem_aw : cover property (@(posedge i_clk) reset_edge && busy_r[CH_MEM_AW]);
  c_reset_mem_w : cover property (@(posedge i_clk) reset_edge && busy_r[CH_MEM_W]);
  c_reset_mem_r : cover property (@(posedge i_clk) reset_edge && busy_r[CH_MEM_R]);
  c_reset_mem_b : cover property (@(posedge i_clk) reset_edge && busy_r[CH_MEM_B]);
  c_reset_io_aw : cover property (@(posedge i_clk) reset_edge && busy_r[CH_IO_AW]);
  c_reset_io_w : cover property (@(posedge i_clk) reset_edge && busy_r[CH_IO_W]);
  c_reset_io_ar : cover property (@(posedge i_clk) reset_edge && busy_r[CH_IO_AR]);
  c_reset_io_r : cover property (@(posedge i_clk) reset_edge && busy_r[CH_IO_R]);
  c_reset_io_b : cover property (@(posedge i_clk) reset_edge && busy_r[CH_IO_B]);

endmodule

// The points below only a unit can see. Each module is bound into its unit
// by the names of that unit's own signals, so a renamed signal stops the
// build instead of losing the point without a word.

// Request intake: a write-back held at its queue head, a grant by age
module hn_cover_req_in #(
    parameter int unsigned AGENTS = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [AGENTS-1:0] hd_valid,
    input logic [AGENTS-1:0] hd_wb,
    input logic [AGENTS-1:0] wb_elig,
    input logic i_free_valid,
    input logic win_retry,
    input logic grant_now,
    input logic pick_valid
);

  c_writeback_waits_at_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (hd_valid & hd_wb & ~wb_elig) != '0);

  // A tracker frees in the cycle of each decision on the registered room
  c_free_with_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid && win_retry);
  c_free_with_grant_and_pick :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid && grant_now && pick_valid);

endmodule

module hn_cover_req_in_wait (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_grant_now,
    input logic [3:0] gold
);

  c_grant_by_age_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_now && (gold != '0));

endmodule

// Trackers: the chain tail completes as a new tracker matches it
module hn_cover_tt #(
    parameter int unsigned TRACKERS = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [TRACKERS-1:0] cam_hit,
    input logic [TRACKERS-1:0] comp_grant
);

  c_tail_completes_at_match :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (cam_hit & comp_grant) != '0);

endmodule

// Directory cache: replays by the re-check
module hn_cover_dcache (
    input logic i_clk,
    input logic i_rst_n,
    input logic replay,
    input logic trk_on_pending,
    input logic trk_lookup_miss
);

  // The fill re-check found the pending way installed
  c_replay_on_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) replay && trk_on_pending);

  // The way re-check found a new victim candidate
  c_replay_on_way :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) replay && trk_lookup_miss);

endmodule

// Directory-cache front end: protected ways, write buffer hold
module hn_cover_dcache_front
  import pvh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic d1_valid_r,
    input logic d1_scrub_r,
    input pass_t d1_pass_r,
    input logic [WAYS-1:0] i_hit,
    input logic [WAYS-1:0] d1_valid_ways,
    input logic [WAYS-1:0] d1_pending,
    input logic [WAYS-1:0] d1_evicting,
    input logic [WAYS-1:0] d1_protected,
    input logic hold_write
);

  logic lookup_miss_d1;
  assign lookup_miss_d1 = d1_valid_r && !d1_scrub_r && (d1_pass_r.kind == PASS_LOOKUP) &&
      !d1_pass_r.bad_addr && (i_hit == '0);

  c_victim_skips_protected_way :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  lookup_miss_d1 &&
                  ((d1_protected & d1_valid_ways & ~d1_pending & ~d1_evicting) != '0));

  c_write_buffer_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) d1_valid_r && hold_write);

endmodule

// Directory memory: posted writes merged into a victim or alone
module hn_cover_dmem_wr #(
    parameter int unsigned VICTIMS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic post_merge,
    input logic post_new,
    input logic [VICTIMS-1:0] probe_hit_r,
    input logic [VICTIMS-1:0] buf_resv
);

  // A victim entry whose readout has not arrived yet
  c_post_merged_into_victim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  post_merge && ((probe_hit_r & buf_resv) != '0));

  c_post_on_its_own :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) post_new);

endmodule

module hn_cover_dmem_fill (
    input logic i_clk,
    input logic i_rst_n,
    input logic chk_park
);

  c_fill_waits_for_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) chk_park);

endmodule
