// Transaction trackers. A tracker holds one operation from allocation to
// completion: its line, the needs that its D3 decisions set and the sticky
// events that meet them. The intake's pick takes a free id, and in the next
// cycle the allocation register writes the tracker while its line is
// compared with every tracker, and a match links the new tracker behind the
// tail of that line's wait chain. Pass requests of all trackers are
// arbitrated into one registered candidate for D0 a cycle. A read whose
// pass parked on a fill and read its line ahead asks for its replay only
// once that line is in the slot. A stashing write's tracker waits for the
// target's reply after the I/O port has its result, and after a drop asks
// for the RESOLVE that writes I.
module pvh_tt
  import pvh_pkg::*;
  import pvh_tt_pkg::*;
#(
    parameter int unsigned AGENTS = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SETS = FULL_SETS
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Allocation from pvh_req_in: the pick takes the free id, and the
    // allocation register follows a cycle later
    input  logic     i_pick,
    output trk_t     o_alloc_trk,
    output logic     o_alloc_avail,
    input  logic     i_alloc_valid,
    input  trk_req_t i_alloc,
    input  trk_t     i_alloc_tracker,

    // Completion, one tracker a cycle
    output logic  o_free_valid,
    output trk_t  o_free_trk,
    output pool_e o_free_pool,
    output logic  o_free_amo,

    // Pass candidate to D0; the kill and the bad address flag apply to the
    // pass taken one cycle earlier
    output logic  o_pass_valid,
    input  logic  i_pass_ready,
    output pass_t o_pass,
    output logic  o_pass_kill,
    output logic  o_pass_bad,

    // D3 decision
    input act_t i_act,

    // Wake-ups for parked passes
    input logic i_install_valid,
    input set_t i_install_set,
    input way_t i_install_way,
    input logic i_way_free_valid,
    input set_t i_way_free_set,
    input logic i_vcrd_free,

    // RSP in, credit-checked
    input logic     i_rsp_in_valid,
    input rsp_msg_t i_rsp_in,

    // Per-tracker events
    input logic [TRACKERS-1:0] i_evt_full,
    input logic [TRACKERS-1:0] i_evt_wr,
    input logic [TRACKERS-1:0] i_evt_fwd,
    input logic [TRACKERS-1:0] i_evt_rsp,
    input logic [TRACKERS-1:0] i_evt_operand,
    input logic [TRACKERS-1:0] i_evt_alu,
    input logic [TRACKERS-1:0] i_evt_io,

    // DATA_STASH cancelled on a poisoned beat
    input logic [TRACKERS-1:0] i_evt_stash_cancel,

    // Any WB_DATA beat, the beats that are beat 1, and the beat's source
    input logic   [TRACKERS-1:0] i_evt_dat_beat,
    input logic   [TRACKERS-1:0] i_evt_dat_in,
    input agent_t                i_dat_beat_src,

    // Trackers that accept DATA in beats from the beat's source, and the
    // beat taken in the cycle before dropped after all
    output logic [TRACKERS-1:0] o_dat_expect,
    output logic                o_beat_drop,

    // Trackers that wait for an OPERAND from the DATA in beat's source
    output logic [TRACKERS-1:0] o_opnd_expect,

    // Atomic execution
    output logic    o_amo_go_valid,
    output amo_go_t o_amo_go,

    // I/O operation finished (data in the slot for reads)
    output logic o_io_done_valid,
    output trk_t o_io_done_trk,
    output logic o_io_done_err,

    // Stash replies accepted in the cycle before
    output logic o_stash_kept,
    output logic o_stash_dropped,

    // Slot emptied before a look-up that follows a recovery, or cut back
    // to an I/O write's own bytes
    output logic o_clear_valid,
    output logic o_keep_valid,
    output trk_t o_clear_trk,

    output err_evt_t o_err,

    output err_cnt_t o_err_cnt
);


  localparam int unsigned ID_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam agent_vec_t AGENT_MASK = agent_mask(AGENTS);

  typedef logic [TRACKERS-1:0] tvec_t;

  function automatic logic is_io_op(trk_op_e op);
    return (op == OP_IO_READ) || (op == OP_IO_WR_FULL) || (op == OP_IO_WR_PART);
  endfunction

  function automatic logic park_wake(park_e on, set_t pset, way_t pway, logic inst_valid,
                                     set_t inst_set, way_t inst_way, logic wfree_valid,
                                     set_t wfree_set, logic vcrd);
    case (on)
      PARK_FILL: return inst_valid && (pset == inst_set) && (pway == inst_way);
      PARK_WAY:  return wfree_valid && (pset == wfree_set);
      PARK_VCRD: return vcrd;
      default:   return 1'b0;
    endcase
  endfunction

  trk_ctl_t [TRACKERS-1:0] ctl_r;
  trk_ctl_t [TRACKERS-1:0] ctl_nxt;

  tvec_t valid_v;
  tvec_t tail_v;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      valid_v[t] = ctl_r[t].valid;
      tail_v[t]  = ctl_r[t].tail;
    end
  end

  // ---------------------------------------------------------------------
  // Allocation, request copy and line compare
  // ---------------------------------------------------------------------
  logic head_valid;
  trk_t head;
  line_addr_t [TRACKERS-1:0] line;
  trk_info_t [TRACKERS-1:0] info;
  tvec_t bad_v;
  tvec_t new_mask;
  logic new_bad;
  tvec_t cam_hit;
  logic link;
  trk_t link_id;
  logic [$clog2(TRACKERS+1)-1:0] free_count;
  tvec_t comp_grant;
  logic comp_fire;
  trk_t comp_id;

  pvh_tt_alloc #(
      .TRACKERS(TRACKERS)
  ) u_alloc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_pick         (i_pick),
      .o_head_valid   (head_valid),
      .o_head         (head),
      .i_alloc_valid  (i_alloc_valid),
      .i_alloc        (i_alloc),
      .i_alloc_tracker(i_alloc_tracker),
      .i_comp_fire    (comp_fire),
      .i_comp_id      (comp_id),
      .i_comp_grant   (comp_grant),
      .i_valid_v      (valid_v),
      .i_tail_v       (tail_v),
      .o_line         (line),
      .o_info         (info),
      .o_bad_v        (bad_v),
      .o_new_mask     (new_mask),
      .o_new_bad      (new_bad),
      .o_cam_hit      (cam_hit),
      .o_link         (link),
      .o_link_id      (link_id),
      .o_free_count   (free_count)
  );

  assign o_alloc_trk   = head;
  assign o_alloc_avail = head_valid;

  // ---------------------------------------------------------------------
  // Pass candidate
  // ---------------------------------------------------------------------
  tvec_t arb_grant;
  logic  cand_bypass;
  tvec_t flight_set;
  tvec_t cand_hold;

  pvh_tt_pass #(
      .TRACKERS(TRACKERS),
      .SETS    (SETS)
  ) u_pass (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctl          (ctl_r),
      .i_line         (line),
      .i_info         (info),
      .i_bad_v        (bad_v),
      .i_alloc_valid  (i_alloc_valid),
      .i_alloc        (i_alloc),
      .i_alloc_tracker(i_alloc_tracker),
      .i_new_bad      (new_bad),
      .i_link         (link),
      .o_pass_valid   (o_pass_valid),
      .i_pass_ready   (i_pass_ready),
      .o_pass         (o_pass),
      .o_pass_kill    (o_pass_kill),
      .o_pass_bad     (o_pass_bad),
      .o_grant        (arb_grant),
      .o_bypass       (cand_bypass),
      .o_flight_set   (flight_set),
      .o_cand_hold    (cand_hold)
  );

  // ---------------------------------------------------------------------
  // Replies, completion, atomic start and I/O release
  // ---------------------------------------------------------------------
  tvec_t rsp_hit;
  tvec_t rsp_as_data;
  tvec_t beat_owed_only;
  rsp_op_e rsp_data_op;
  logic rsp_data_op_in;
  logic rsp_err;
  line_addr_t rsp_line;
  tvec_t relook_pick;
  tvec_t amo_grant;
  tvec_t io_grant;

  pvh_tt_done #(
      .TRACKERS(TRACKERS)
  ) u_done (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctl          (ctl_r),
      .i_line         (line),
      .i_info         (info),
      .i_new_mask     (new_mask),
      .i_cand_hold    (cand_hold),
      // A look-up after recovery empties its slot, never beside the
      // pick's slot clear
      .i_alloc_valid  (i_pick),
      .i_rsp_in_valid (i_rsp_in_valid),
      .i_rsp_in       (i_rsp_in),
      .o_rsp_hit      (rsp_hit),
      .o_rsp_as_data  (rsp_as_data),
      .o_rsp_data_op  (rsp_data_op),
      .o_rsp_err      (rsp_err),
      .o_rsp_line     (rsp_line),
      .o_stash_kept   (o_stash_kept),
      .o_stash_dropped(o_stash_dropped),
      .i_evt_dat_beat (i_evt_dat_beat),
      .i_evt_full     (i_evt_full),
      .i_dat_beat_src (i_dat_beat_src),
      .i_beat_owed    (beat_owed_only),
      .o_beat_drop    (o_beat_drop),
      .o_relook_pick  (relook_pick),
      .o_clear_valid  (o_clear_valid),
      .o_keep_valid   (o_keep_valid),
      .o_clear_trk    (o_clear_trk),
      .o_comp_grant   (comp_grant),
      .o_comp_fire    (comp_fire),
      .o_comp_id      (comp_id),
      .o_amo_grant    (amo_grant),
      .o_io_grant     (io_grant),
      .o_free_valid   (o_free_valid),
      .o_free_trk     (o_free_trk),
      .o_free_pool    (o_free_pool),
      .o_free_amo     (o_free_amo),
      .o_amo_go_valid (o_amo_go_valid),
      .o_amo_go       (o_amo_go),
      .o_io_done_valid(o_io_done_valid),
      .o_io_done_trk  (o_io_done_trk),
      .o_io_done_err  (o_io_done_err)
  );

  // ---------------------------------------------------------------------
  // Timeouts and errors
  // ---------------------------------------------------------------------
  stamp_t tick;

  pvh_tt_timeout #(
      .TRACKERS(TRACKERS)
  ) u_timeout (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_timeout    (i_cfg.timeout),
      .i_ctl        (ctl_r),
      .i_line       (line),
      .i_info       (info),
      .i_cand_hold  (cand_hold),
      .i_alloc_valid(i_alloc_valid),
      .i_head       (i_alloc_tracker),
      .o_tick       (tick),
      .i_rsp_err    (rsp_err),
      .i_rsp_op     (i_rsp_in.op),
      .i_rsp_src    (i_rsp_in.src),
      .i_rsp_trk    (i_rsp_in.trk),
      .i_rsp_line   (rsp_line),
      .o_err        (o_err),
      .o_err_cnt    (o_err_cnt)
  );

  // ---------------------------------------------------------------------
  // Tracker state
  // ---------------------------------------------------------------------
  logic act_park_wake;
  set_t install_set;
  set_t way_free_set;

  assign install_set = set_t'(i_install_set[SET_W-1:0]);
  assign way_free_set = set_t'(i_way_free_set[SET_W-1:0]);
  assign rsp_data_op_in = (i_rsp_in.op == RSP_PUTS) || (i_rsp_in.op == RSP_PUTX) ||
      (i_rsp_in.op == RSP_RECALL_DATA);
  assign act_park_wake = park_wake(
      i_act.park_on,
      set_t'(i_act.park_set[SET_W-1:0]),
      i_act.park_way,
      i_install_valid,
      install_set,
      i_install_way,
      i_way_free_valid,
      way_free_set,
      i_vcrd_free
  );

  // D3 decision, decoded once for every tracker, so that each tracker only
  // selects. A reply phase with no agent left to wait for asks for its
  // RESOLVE or RECOVER pass at once.
  tvec_t act_hit;
  logic d3_park;
  logic d3_ahead;
  logic d3_serve;
  logic d3_wait;
  logic d3_wait_none;
  logic d3_preq;
  agent_vec_t d3_pending;
  reply_kind_e d3_rkind;
  pass_kind_e d3_next_kind;

  assign d3_park = !i_act.replay && i_act.park;
  assign d3_ahead = d3_park && i_act.mem_rd;
  assign d3_serve = !i_act.replay && !i_act.park;
  assign d3_pending = i_act.reply_from & AGENT_MASK;
  assign d3_wait = d3_serve && (i_act.need.replies || i_act.recover);
  assign d3_wait_none = d3_wait && (d3_pending == '0);
  assign d3_preq = i_act.replay || (d3_park && act_park_wake && !d3_ahead) || d3_wait_none;
  assign d3_next_kind = i_act.recover ? PASS_RECOVER : PASS_RESOLVE;

  always_comb begin
    if (i_act.recover || (i_act.fwd_op == FWD_RECALL)) begin
      d3_rkind = RK_RECALL;
    end else if (i_act.fwd_op == FWD_INV) begin
      d3_rkind = RK_INV;
    end else begin
      d3_rkind = RK_OWNER;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      act_hit[t] = i_act.valid && (i_act.trk == trk_t'(t));
    end
  end

  // Pending sets empty after this cycle's reply. Whether a set holds one
  // agent at most, and which, is worked out from registers, and the reply
  // that empties it is the one the check takes from that agent. The reply
  // then only compares its tracker, source and kind, and no set is reduced
  // or indexed behind RSP in. The agent's id is an OR of the indexes of the
  // set bits, which is exact for a set of one.
  logic [2**$bits(reply_kind_e)-1:0] rsp_kind;
  tvec_t pend_none;
  tvec_t pend_last;
  agent_t [TRACKERS-1:0] last_agent;
  tvec_t pend_empty;

  always_comb begin
    rsp_kind = '0;
    rsp_kind[RK_OWNER] = (i_rsp_in.op == RSP_ACCEPTS) || (i_rsp_in.op == RSP_PUTS) ||
        (i_rsp_in.op == RSP_EJECT) || (i_rsp_in.op == RSP_PUTX);
    rsp_kind[RK_INV] = (i_rsp_in.op == RSP_INV_ACK);
    rsp_kind[RK_RECALL] = (i_rsp_in.op == RSP_RECALL_DATA) || (i_rsp_in.op == RSP_RECALL_ACK);
  end

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      pend_none[t] = (ctl_r[t].pending == '0);
      pend_last[t] = ((PICK_W'(ctl_r[t].pending) & ~lowest_onehot(PICK_W'(ctl_r[t].pending))) ==
                      '0);
      last_agent[t] = '0;
      for (int unsigned agent = 0; agent < AGENTS_MAX; agent++) begin
        if (ctl_r[t].pending[agent]) begin
          last_agent[t] = last_agent[t] | agent_t'(agent);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      pend_empty[t] = pend_none[t] ||
          (i_rsp_in_valid && (i_rsp_in.trk == trk_t'(t)) && ctl_r[t].valid && ctl_r[t].rphase &&
           pend_last[t] && (last_agent[t] == i_rsp_in.src) && rsp_kind[ctl_r[t].rkind]);
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      trk_ctl_t c;
      logic rsp_stash;
      logic stash_kept;
      logic stash_lost;
      logic rsp_is_data;
      c = ctl_r[t];
      rsp_is_data = rsp_as_data[t] || rsp_data_op_in;
      rsp_stash = (i_rsp_in.op == RSP_STASH_KEPT) || (i_rsp_in.op == RSP_STASH_DROPPED);
      stash_kept = rsp_hit[t] && (i_rsp_in.op == RSP_STASH_KEPT);
      stash_lost = (rsp_hit[t] && (i_rsp_in.op == RSP_STASH_DROPPED)) ||
          (i_evt_stash_cancel[t] && ctl_r[t].need.stash && !ctl_r[t].stash_reply);

      if (new_mask[t]) begin
        // New tracker. It waits behind the tail of its line, or its first
        // lookup goes to D0 or the candidate, or waits for the arbiter. A
        // bad address never becomes a tail, so a second request for the
        // line is checked on its own.
        c = '0;
        c.valid = 1'b1;
        c.tail = !new_bad;
        c.blocked = link;
        c.pred = link ? link_id : '0;
        c.preq = !link && !cand_bypass;
        c.flight = flight_set[t];
        c.pkind = PASS_LOOKUP;
        c.need.io = is_io_op(i_alloc.op);
        c.stamp = tick;
      end else if (c.valid) begin
        // Chain link and wake-up
        if (cam_hit[t] && link) begin
          c.tail = 1'b0;
        end
        if (c.blocked && comp_fire && (c.pred == comp_id)) begin
          c.blocked = 1'b0;
          c.preq = 1'b1;
          c.pkind = PASS_LOOKUP;
        end

        // Pass request loaded into the candidate, pass taken by D0
        if (arb_grant[t]) begin
          c.preq = 1'b0;
        end
        if (flight_set[t]) begin
          c.flight = 1'b1;
        end

        // Sticky events
        c.full = c.full | i_evt_full[t];
        c.wr = c.wr | i_evt_wr[t];
        c.alu = c.alu | i_evt_alu[t];
        c.io = c.io | i_evt_io[t];
        c.opnd = c.opnd | i_evt_operand[t];
        // An agent may send beat 1 of its data ahead of beat 0, so each
        // beat has a flag of its own
        c.dat_beats[0] = c.dat_beats[0] | (i_evt_dat_beat[t] && !i_evt_dat_in[t]);
        c.dat_beats[1] = c.dat_beats[1] | i_evt_dat_in[t];
        c.fwd_done = c.fwd_done | i_evt_fwd[t];
        c.rsp_done = c.rsp_done | i_evt_rsp[t];
        if (i_evt_dat_beat[t]) begin
          c.beat_in  = 1'b1;
          c.beat_src = i_dat_beat_src;
        end

        // Replies
        if (rsp_hit[t] && !rsp_stash) begin
          if (i_rsp_in.op == RSP_COMP_ACK) begin
            c.cack = 1'b1;
          end else begin
            c.pending[i_rsp_in.src] = 1'b0;
            if (i_rsp_in.op != RSP_INV_ACK && (rsp_is_data || !c.rdata)) begin
              c.owner = i_rsp_in.src;
              c.reply = rsp_as_data[t] ? rsp_data_op : i_rsp_in.op;
            end
            c.rdata = c.rdata | rsp_is_data;
          end
        end

        // Stash answered. A drop, or DATA_STASH cancelled, asks for the
        // RESOLVE that writes I, which carries the drop as its reply.
        if (stash_kept) begin
          c.stash_reply = 1'b1;
        end
        // The recall's data flag is cleared as well, because the drop's
        // RESOLVE carries no data and the beats are in by then.
        if (stash_lost) begin
          c.stash_reply = 1'b1;
          c.stash_drop = 1'b1;
          c.preq = 1'b1;
          c.pkind = PASS_RESOLVE;
          c.reply = RSP_STASH_DROPPED;
          c.rdata = 1'b0;
        end

        // Start of the atomic and end of the I/O operation
        if (amo_grant[t]) begin
          c.amo_sent = 1'b1;
        end
        if (io_grant[t]) begin
          c.io_sent = 1'b1;
        end

        // D3 decision. The tracker's pass is in flight, so no wake-up,
        // reply phase, look-up after a recovery or completion meets it,
        // and the decision only selects what was decoded above.
        if (act_hit[t]) begin
          c.flight = 1'b0;
          c.preq   = d3_preq;
          if (d3_park) begin
            c.park_on  = i_act.park_on;
            c.park_set = set_t'(i_act.park_set[SET_W-1:0]);
            c.park_way = i_act.park_way;
            // A wake-up in the decision's own cycle is not missed
            c.parked   = !act_park_wake;
          end
          // The line read ahead has only just been asked for
          if (d3_ahead) begin
            c.ahead      = 1'b1;
            c.ahead_wait = act_park_wake;
          end
          if (d3_serve) begin
            c.need  = c.need | i_act.need;
            c.error = c.error | i_act.error;
            c.ahead = 1'b0;
            // A dropped line leaves the slot empty for the beats that
            // this decision asks for
            if (i_act.ahead_drop) begin
              c.full = 1'b0;
            end
            // The RESOLVE after a drop has left D3
            if (ctl_r[t].stash_drop) begin
              c.stash_drop = 1'b0;
            end
            // An event in the decision's cycle belongs to the new job
            if (i_act.fwd_valid) begin
              c.fwd_need = 1'b1;
              c.fwd_done = i_evt_fwd[t];
            end
            if (i_act.rsp_valid) begin
              c.rsp_need = 1'b1;
              c.rsp_done = i_evt_rsp[t];
            end
            if (c.pkind == PASS_RECOVER) begin
              c.relook = (info[t].op != OP_RECOVER);
            end
          end
          if (d3_wait) begin
            c.rphase  = !d3_wait_none;
            c.pending = d3_pending;
            c.owner   = '0;
            c.reply   = RSP_RETRY;
            c.rdata   = 1'b0;
            c.beat_in = 1'b0;
            c.recover = i_act.recover && !d3_wait_none;
            c.rkind   = d3_rkind;
          end
          if (d3_wait_none) begin
            c.pkind = d3_next_kind;
          end
        end else begin
          // Parked pass woken
          if (c.parked && park_wake(
                  c.park_on,
                  c.park_set,
                  c.park_way,
                  i_install_valid,
                  install_set,
                  i_install_way,
                  i_way_free_valid,
                  way_free_set,
                  i_vcrd_free
              )) begin
            c.parked = 1'b0;
            c.preq = !c.ahead;
            c.ahead_wait = c.ahead;
          end

          // The replay of a read ahead goes once its line is in
          if (c.ahead_wait && c.full) begin
            c.ahead_wait = 1'b0;
            c.preq = 1'b1;
          end

          // Every expected reply in
          if (c.rphase && pend_empty[t] && !c.flight && !c.preq) begin
            c.rphase = 1'b0;
            c.preq = 1'b1;
            c.pkind = c.recover ? PASS_RECOVER : PASS_RESOLVE;
            c.recover = 1'b0;
          end

          // Recovery finished, look up the original operation again. The
          // slot is emptied in this cycle, or cut back to an I/O write's
          // own bytes, so the recalled data and its memory write no longer
          // count, and an atomic waits for its own read.
          if (relook_pick[t]) begin
            c.relook = 1'b0;
            c.preq = 1'b1;
            c.pkind = PASS_LOOKUP;
            c.need.mem_wr = 1'b0;
            c.wr = 1'b0;
            c.full = 1'b0;
            c.rdata = 1'b0;
            c.dat_beats = '0;
          end

          if (comp_grant[t]) begin
            c = '0;
          end
        end
      end
      ctl_nxt[t] = c;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        ctl_r[t] <= '0;
      end
    end else begin
      ctl_r <= ctl_nxt;
    end
  end

  // ---------------------------------------------------------------------
  // DATA in accepted from the agents that may hold the line dirty: one that
  // still owes an owner or recall reply, the one whose reply carried data,
  // the one that answered an I/O read's forward, and the requester of a
  // PUTX. An atomic's slot also waits for a line, but after a clean
  // RECALL_ACK that line comes from memory, so owner beats are refused then.
  // The beat's source is decoded once and each tracker only masks.
  // ---------------------------------------------------------------------
  agent_vec_t beat_src_bit;

  assign beat_src_bit = agent_vec_t'(1) << i_dat_beat_src;

  // A clean reply in the beat's cycle counts as already in. Such a beat is
  // taken here while its agent still owes the reply, and pvh_tt_done drops
  // it a cycle later when nothing but that reply let it in. A slot that
  // fills in this cycle takes no more beats after it.
  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      logic owes_reply;
      logic sent_data;
      logic io_owner;
      logic putx_src;
      logic io_answer;
      logic putx_data;
      logic full_after;
      owes_reply = ctl_r[t].rphase && (ctl_r[t].rkind != RK_INV) &&
          ((ctl_r[t].pending & beat_src_bit) != '0);
      sent_data = ctl_r[t].rdata && (ctl_r[t].owner == i_dat_beat_src);
      // The reply stays RETRY from the start of the phase until an owner
      // answers, and a look-up after a recovery leaves the kind at RECALL
      io_owner = (info[t].op == OP_IO_READ) && ctl_r[t].need.data &&
          (ctl_r[t].rkind == RK_OWNER) && (ctl_r[t].reply != RSP_RETRY) &&
          (ctl_r[t].owner == i_dat_beat_src);
      putx_src = (info[t].op == OP_PUTX) && ctl_r[t].need.mem_wr && (info[t].src == i_dat_beat_src);
      io_answer = io_owner && !ctl_r[t].full;
      putx_data = putx_src && !ctl_r[t].full;
      o_dat_expect[t] = ctl_r[t].valid && (owes_reply || sent_data || io_answer || putx_data);
      full_after = ctl_r[t].full || i_evt_full[t];
      beat_owed_only[t] = !(ctl_r[t].valid &&
          (sent_data || ((io_owner || putx_src) && !full_after)));
    end
  end

  // An atomic takes its operand from its own requester, once. The tracker
  // sees the operand event three cycles after the beat, so a second beat in
  // between passes here and pvh_atomic refuses it as a duplicate.
  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      o_opnd_expect[t] = ctl_r[t].valid && ctl_r[t].need.operand && !ctl_r[t].opnd &&
          (info[t].src == i_dat_beat_src);
    end
  end

  // Fields other units use
  logic unused_in;
  assign unused_in = ^{i_alloc.qos, i_act, i_install_set, i_way_free_set};

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  tvec_t blocked_v;
  tvec_t flight_v;
  tvec_t line_peers;
  logic [$clog2(TRACKERS+1)-1:0] valid_count;
  logic act_trk_ok;

  if (TRACKERS < TRK_MAX) begin : g_act_range
    assign act_trk_ok = (i_act.trk < trk_t'(TRACKERS));
  end else begin : g_act_full
    assign act_trk_ok = 1'b1;
  end

  always_comb begin
    valid_count = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      blocked_v[t] = ctl_r[t].blocked;
      flight_v[t] = ctl_r[t].flight;
      valid_count = valid_count + ($clog2(TRACKERS + 1))'(ctl_r[t].valid);
      line_peers[t] = i_alloc_valid && ctl_r[t].valid && !bad_v[t] && !comp_grant[t] &&
          (line[t] == i_alloc.addr);
    end
  end

  function automatic tvec_t chain_succ(trk_t id);
    tvec_t v;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      v[t] = ctl_r[t].valid && (ctl_r[t].pred == id);
    end
    return v;
  endfunction

  // Handshakes
  a_alloc_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick |-> o_alloc_avail);
  a_act_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act.valid |-> act_trk_ok && flight_v[i_act.trk[ID_W-1:0]]);
  a_beat1_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_evt_dat_in & ~i_evt_dat_beat) == '0);

  // The free list and the allocation register account for every tracker
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count + valid_count + ($clog2(
      TRACKERS + 1
  ))'(i_alloc_valid) == ($clog2(
      TRACKERS + 1
  ))'(TRACKERS));

  // One tracker per line active: when a new tracker links to none, no other
  // tracker holds its line
  a_one_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid && !link |-> line_peers == '0);

  // Chain integrity
  for (genvar t = 0; t < TRACKERS; t++) begin : g_chain_asserts
    a_pred_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ctl_r[t].valid && ctl_r[t].blocked |->
        valid_v[ctl_r[t].pred[ID_W-1:0]] && !tail_v[ctl_r[t].pred[ID_W-1:0]] &&
        (line[ctl_r[t].pred[ID_W-1:0]] == line[t]));
    a_blocked_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ctl_r[t].blocked |-> !ctl_r[t].preq && !ctl_r[t].flight && !ctl_r[t].parked);
    a_one_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {ctl_r[t].preq, cand_hold[t], ctl_r[t].flight, ctl_r[t].parked, ctl_r[t].ahead_wait}
    ));
    // The D3 branch of the update leaves out the reply check, the wake-ups,
    // the look-up after a recovery and completion
    a_flight_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ctl_r[t].flight |-> !ctl_r[t].rphase && !ctl_r[t].relook && !ctl_r[t].blocked &&
        !relook_pick[t] && !comp_grant[t] && !amo_grant[t]);

    // Stashing: pvh_data cancels only a DATA_STASH whose reply is awaited,
    // and never beside that reply. A drop finds the tracker with no pass,
    // and its RESOLVE asks for nothing.
    a_cancel_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_evt_stash_cancel[t] |->
        ctl_r[t].valid && ctl_r[t].need.stash && !ctl_r[t].stash_reply &&
        !(rsp_hit[t] && ((i_rsp_in.op == RSP_STASH_KEPT) || (i_rsp_in.op == RSP_STASH_DROPPED))));
    a_drop_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ctl_nxt[t].stash_drop && !ctl_r[t].stash_drop |->
        !ctl_r[t].preq && !cand_hold[t] && !ctl_r[t].flight && !ctl_r[t].parked &&
        !ctl_r[t].rphase && !ctl_r[t].relook);
    a_drop_pass_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_act.valid && (i_act.trk == trk_t'(t)) && !i_act.park && !i_act.replay &&
        ctl_r[t].stash_drop |->
        (i_act.need == '0) && !i_act.fwd_valid && !i_act.rsp_valid && !i_act.recover);
  end

  // The final pass of a stashing write is a LOOKUP or RESOLVE that waits
  // for no replies, once per tracker
  a_stash_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act.valid && !i_act.park && !i_act.replay && i_act.need.stash |->
      !i_act.need.replies && !i_act.recover && !ctl_r[i_act.trk[ID_W-1:0]].need.stash &&
      (ctl_r[i_act.trk[ID_W-1:0]].pkind != PASS_RECOVER));
  // Read ahead: one line read at a time, asked for on an empty slot, and
  // no pass, drop or completion before it is in
  for (genvar t = 0; t < TRACKERS; t++) begin : g_ahead_asserts
    a_ahead_one_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        act_hit[t] && i_act.mem_rd |-> !ctl_r[t].ahead);
    a_ahead_empty_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        act_hit[t] && d3_ahead |-> !ctl_r[t].full && !i_evt_full[t] &&
        (ctl_r[t].pkind == PASS_LOOKUP));
    a_ahead_pass_in :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ctl_r[t].ahead && (ctl_r[t].preq || cand_hold[t] || ctl_r[t].flight) |-> ctl_r[t].full);
    a_ahead_wait_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ctl_r[t].ahead_wait |-> ctl_r[t].ahead && !ctl_r[t].full);
    a_ahead_drop_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        act_hit[t] && i_act.ahead_drop |-> ctl_r[t].ahead && ctl_r[t].full && !i_evt_full[t]);
    a_ahead_read_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ctl_r[t].ahead |-> (ctl_r[t].pkind == PASS_LOOKUP) && !ctl_r[t].rphase &&
        ((info[t].op == OP_GETS) || (info[t].op == OP_GET_INSTR) || (info[t].op == OP_GETX)));
    a_ahead_drop_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        act_hit[t] && i_act.ahead_drop |-> !i_act.send_valid && !i_act.mem_rd);
    a_ahead_no_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) comp_grant[t] |-> !ctl_r[t].ahead);
  end

  a_one_successor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) comp_fire |-> $onehot0(
      blocked_v & chain_succ(comp_id)
  ));

  // Replies are awaited as a set of agents, never as a count. A recovery
  // waits for every agent of the build, and no tracker waits for an agent
  // outside it.
  a_recover_every_agent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act.valid && !i_act.park && !i_act.replay && i_act.recover |->
      i_act.need.replies && (i_act.reply_from == AGENT_MASK));
  for (genvar t = 0; t < TRACKERS; t++) begin : g_pending_asserts
    a_pending_in_build :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (ctl_r[t].pending & ~AGENT_MASK) == '0);
    a_pending_in_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !ctl_r[t].rphase |-> (ctl_r[t].pending == '0));
    a_pending_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ctl_r[t].valid && !new_mask[t] && !act_hit[t] && !comp_grant[t] |->
        (pend_empty[t] == (ctl_nxt[t].pending == '0)));
  end

  // A beat dropped beside a clean reply came from the reply's agent, which
  // no longer sends that tracker data
  logic [ID_W-1:0] drop_id;
  agent_t drop_src;
  logic drop_pair;
  logic drop_expect;

  always_ff @(posedge i_clk) begin
    drop_id <= i_rsp_in.trk[ID_W-1:0];
    drop_src <= i_dat_beat_src;
    drop_pair <= i_rsp_in_valid && (i_rsp_in.src == i_dat_beat_src) &&
        (32'(i_rsp_in.trk) < TRACKERS) && i_evt_dat_beat[i_rsp_in.trk[ID_W-1:0]];
  end

  assign drop_expect = ctl_r[drop_id].valid &&
      ((ctl_r[drop_id].rphase && (ctl_r[drop_id].rkind != RK_INV) &&
        ctl_r[drop_id].pending[drop_src]) ||
       (ctl_r[drop_id].rdata && (ctl_r[drop_id].owner == drop_src)) ||
       ((info[drop_id].op == OP_IO_READ) && ctl_r[drop_id].need.data && !ctl_r[drop_id].full &&
        (ctl_r[drop_id].rkind == RK_OWNER) && (ctl_r[drop_id].reply != RSP_RETRY) &&
        (ctl_r[drop_id].owner == drop_src)) ||
       ((info[drop_id].op == OP_PUTX) && ctl_r[drop_id].need.mem_wr && !ctl_r[drop_id].full &&
        (info[drop_id].src == drop_src)));

  a_beat_drop_unwaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_drop |-> drop_pair && !drop_expect);
`endif

endmodule
