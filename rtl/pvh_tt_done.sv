// Tracker replies and completion. A reply on RSP in is checked against the
// source and kind its tracker waits for. Trackers whose needs are all met
// complete, start their atomic or release their I/O operation, one of each
// a cycle. An I/O operation is released without waiting for its stash. The
// completion grant is registered after its arbiter, and the atomic and I/O
// readiness before theirs; a tracker that is ready stays ready until its
// grant takes effect, so the grant is never stale. A COMP_ACK that meets a
// tracker's last need is granted from the reply itself while no other
// tracker is ready, and the free leaves with the registered grant.
module pvh_tt_done
  import pvh_pkg::*;
  import pvh_tt_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    input trk_ctl_t   [TRACKERS-1:0] i_ctl,
    input line_addr_t [TRACKERS-1:0] i_line,
    input trk_info_t  [TRACKERS-1:0] i_info,
    input logic       [TRACKERS-1:0] i_new_mask,
    input logic       [TRACKERS-1:0] i_cand_hold,
    input logic                      i_alloc_valid,

    // RSP in, credit-checked
    input  logic                      i_rsp_in_valid,
    input  rsp_msg_t                  i_rsp_in,
    output logic       [TRACKERS-1:0] o_rsp_hit,
    output logic       [TRACKERS-1:0] o_rsp_as_data,
    output rsp_op_e                   o_rsp_data_op,
    output logic                      o_rsp_err,
    output line_addr_t                o_rsp_line,
    output logic                      o_stash_kept,
    output logic                      o_stash_dropped,

    // WB_DATA beats and full slots of this cycle, by tracker, the beat's
    // source, the trackers that take it only because its agent owes a
    // reply, and the beat of the cycle before dropped because the clean
    // reply beside it left its agent owing the tracker no data
    input  logic   [TRACKERS-1:0] i_evt_dat_beat,
    input  logic   [TRACKERS-1:0] i_evt_full,
    input  agent_t                i_dat_beat_src,
    input  logic   [TRACKERS-1:0] i_beat_owed,
    output logic                  o_beat_drop,

    // Look-up after a recovery: the slot is emptied, or an I/O write's
    // slot is cut back to its own bytes
    output logic [TRACKERS-1:0] o_relook_pick,
    output logic                o_clear_valid,
    output logic                o_keep_valid,
    output trk_t                o_clear_trk,

    // Grants
    output logic [TRACKERS-1:0] o_comp_grant,
    output logic                o_comp_fire,
    output trk_t                o_comp_id,
    output logic [TRACKERS-1:0] o_amo_grant,
    output logic [TRACKERS-1:0] o_io_grant,

    // Registered results
    output logic    o_free_valid,
    output trk_t    o_free_trk,
    output pool_e   o_free_pool,
    output logic    o_free_amo,
    output logic    o_amo_go_valid,
    output amo_go_t o_amo_go,
    output logic    o_io_done_valid,
    output trk_t    o_io_done_trk,
    output logic    o_io_done_err
);

  localparam int unsigned ID_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;

  typedef logic [ID_W-1:0] id_t;
  typedef logic [TRACKERS-1:0] tvec_t;
  localparam int unsigned POOL_W = $bits(pool_e);
  typedef logic [POOL_W-1:0] pool_t;

  // ---------------------------------------------------------------------
  // Replies on RSP in. Every tracker checks the reply against its own state
  // and the tracker id only selects, because a select of the state by the
  // id ahead of the check missed the clock.
  // ---------------------------------------------------------------------
  id_t   rsp_id;
  logic  rsp_trk_ok;
  tvec_t rsp_sel;
  tvec_t rsp_expected_v;
  tvec_t rsp_as_data_v;
  logic  rsp_expected;
  logic  rsp_clean;
  logic  rsp_as_data;

  assign rsp_id = i_rsp_in.trk[ID_W-1:0];

  if (TRACKERS < TRK_MAX) begin : g_trk_range
    assign rsp_trk_ok = (i_rsp_in.trk < trk_t'(TRACKERS));
  end else begin : g_trk_full
    assign rsp_trk_ok = 1'b1;
  end

  // Clean replies after which their agent owes no data
  tvec_t rsp_io_answer_v;
  logic  rsp_ends;

  // A clean reply from an agent whose WB_DATA is already in broke the agent
  // rules. We take it as the reply that carries data, so the data is used
  // and not lost, and log it. The forward of an I/O read brings data with
  // every reply, so it is exempt. A beat of the reply's own cycle counts as
  // one after the reply, so it is not compared here.
  assign rsp_clean = (i_rsp_in.op == RSP_ACCEPTS) || (i_rsp_in.op == RSP_EJECT) ||
      (i_rsp_in.op == RSP_RECALL_ACK);

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      logic from_pending;
      logic expected;
      rsp_sel[t] = rsp_trk_ok && (rsp_id == id_t'(t));
      from_pending = i_ctl[t].rphase && i_ctl[t].pending[i_rsp_in.src];
      case (i_rsp_in.op)
        RSP_COMP_ACK:
        expected = i_ctl[t].need.comp_ack && !i_ctl[t].cack && (i_rsp_in.src == i_info[t].src);
        RSP_ACCEPTS, RSP_PUTS, RSP_EJECT, RSP_PUTX:
        expected = from_pending && (i_ctl[t].rkind == RK_OWNER);
        RSP_INV_ACK: expected = from_pending && (i_ctl[t].rkind == RK_INV);
        RSP_RECALL_ACK, RSP_RECALL_DATA:
        expected = from_pending && (i_ctl[t].rkind == RK_RECALL);
        RSP_STASH_KEPT, RSP_STASH_DROPPED:
        expected = i_ctl[t].need.stash && !i_ctl[t].stash_reply &&
            (i_info[t].hint.target == STASH_TGT_W'(i_rsp_in.src));
        RSP_RETRY, RSP_CRD_GRANT, RSP_DBID, RSP_WB_ACK, RSP_UPG_ACK, RSP_ERROR: expected = 1'b0;
        default: expected = 1'b0;
      endcase
      rsp_expected_v[t] = expected && i_ctl[t].valid;
      rsp_as_data_v[t] = rsp_clean && i_ctl[t].beat_in &&
          (i_ctl[t].beat_src == i_rsp_in.src) && (i_info[t].op != OP_IO_READ);
      // An expected clean reply taken as clean leaves its agent owing no
      // data, unless it answers an I/O read's forward whose slot still
      // waits for the line. This reads registers alone, so the reply only
      // selects it.
      rsp_io_answer_v[t] = (i_info[t].op == OP_IO_READ) && i_ctl[t].need.data &&
          !i_ctl[t].full && !i_evt_full[t] && (i_ctl[t].rkind == RK_OWNER) && !i_ctl[t].rdata;
    end
  end

  assign rsp_expected = ((rsp_sel & rsp_expected_v) != '0);
  assign rsp_as_data = ((rsp_sel & rsp_as_data_v) != '0);
  assign rsp_ends = rsp_clean && !rsp_as_data &&
      ((rsp_sel & rsp_expected_v & ~rsp_io_answer_v) != '0);

  assign o_rsp_hit = i_rsp_in_valid ? (rsp_sel & rsp_expected_v) : '0;
  assign o_rsp_as_data = rsp_as_data_v;
  assign o_rsp_data_op = (i_rsp_in.op == RSP_ACCEPTS) ? RSP_PUTS :
      (i_rsp_in.op == RSP_EJECT) ? RSP_PUTX : RSP_RECALL_DATA;
  assign o_rsp_err = i_rsp_in_valid && (!rsp_expected || rsp_as_data);
  assign o_rsp_line = (rsp_trk_ok && i_ctl[rsp_id].valid) ? i_line[rsp_id] : '0;

  // Accepted stash replies for the counters, registered so that the reply
  // check reaches no counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stash_kept <= 1'b0;
      o_stash_dropped <= 1'b0;
    end else begin
      o_stash_kept <= i_rsp_in_valid && rsp_expected && (i_rsp_in.op == RSP_STASH_KEPT);
      o_stash_dropped <= i_rsp_in_valid && rsp_expected && (i_rsp_in.op == RSP_STASH_DROPPED);
    end
  end

  // A WB_DATA beat in the cycle of a clean reply from its agent counts as
  // arriving after the reply. When the beat got in only because the agent
  // owed that reply, pvh_data drops it from its port register a cycle
  // later. The reply's outcome and the pairing of the two ports' tracker
  // ids and sources are registered apart, so neither port reaches the
  // other's decision.
  logic rsp_ends_r;
  logic beat_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_ends_r  <= 1'b0;
      beat_pair_r <= 1'b0;
    end else begin
      rsp_ends_r <= i_rsp_in_valid && rsp_ends;
      beat_pair_r <= rsp_trk_ok && i_evt_dat_beat[rsp_id] && i_beat_owed[rsp_id] &&
          (i_dat_beat_src == i_rsp_in.src);
    end
  end

  assign o_beat_drop = rsp_ends_r && beat_pair_r;

  // ---------------------------------------------------------------------
  // Per-tracker readiness
  // ---------------------------------------------------------------------
  tvec_t quiet;
  tvec_t quiet_io;
  tvec_t met_rest;
  tvec_t met;
  tvec_t stash_met;
  tvec_t comp_ready;
  tvec_t ack_ready;
  tvec_t amo_ready;
  tvec_t io_ready;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      quiet[t] = i_ctl[t].valid && !i_ctl[t].blocked && !i_ctl[t].preq && !i_cand_hold[t] &&
          !i_ctl[t].flight && !i_ctl[t].parked && !i_ctl[t].ahead_wait && !i_ctl[t].rphase &&
          !i_ctl[t].relook;
      // The RESOLVE after a stash drop adds no need, so the I/O release
      // does not wait for it
      quiet_io[t] = i_ctl[t].valid && !i_ctl[t].blocked && !i_ctl[t].rphase && !i_ctl[t].relook &&
          (i_ctl[t].stash_drop ||
           (!i_ctl[t].preq && !i_cand_hold[t] && !i_ctl[t].flight && !i_ctl[t].parked &&
            !i_ctl[t].ahead_wait));
      // Every need but the COMP_ACK, the slot, the I/O release and the stash
      met_rest[t] = (!i_ctl[t].need.mem_wr || i_ctl[t].wr) &&
          (!i_ctl[t].need.alu || i_ctl[t].alu) && (!i_ctl[t].need.operand || i_ctl[t].opnd) &&
          (!i_ctl[t].fwd_need || i_ctl[t].fwd_done) && (!i_ctl[t].rsp_need || i_ctl[t].rsp_done) &&
          (!i_ctl[t].rdata || (i_ctl[t].dat_beats == '1));
      met[t] = (!i_ctl[t].need.comp_ack || i_ctl[t].cack) &&
          (!i_ctl[t].need.data || i_ctl[t].full) && met_rest[t];
      // The stash reply is in, and after a drop its RESOLVE has left D3
      stash_met[t] = !i_ctl[t].need.stash || (i_ctl[t].stash_reply && !i_ctl[t].stash_drop);
      comp_ready[t] = quiet[t] && !i_new_mask[t] && met[t] && (!i_ctl[t].need.io || i_ctl[t].io) &&
          stash_met[t];
      // Every need met but the COMP_ACK, with the slot full from this
      // cycle's event. It reads registers alone, so the reply only selects.
      ack_ready[t] = quiet[t] && !i_new_mask[t] && i_ctl[t].need.comp_ack && !i_ctl[t].cack &&
          (!i_ctl[t].need.data || i_ctl[t].full || i_evt_full[t]) && met_rest[t] &&
          (!i_ctl[t].need.io || i_ctl[t].io) && stash_met[t];
      io_ready[t] = quiet_io[t] && !i_new_mask[t] && met[t] && i_ctl[t].need.io &&
          !i_ctl[t].io_sent;
      amo_ready[t] = quiet[t] && i_ctl[t].need.alu && !i_ctl[t].amo_sent && i_ctl[t].full &&
          i_ctl[t].opnd;
    end
  end

  // ---------------------------------------------------------------------
  // Look-up after a recovery. The recalled data has been written back, so
  // the slot is emptied and the request reads memory like any other. One
  // a cycle, and never beside an allocation, which clears a slot too.
  // ---------------------------------------------------------------------
  tvec_t relook_ready;
  tvec_t relook_first;
  tvec_t slot_kept;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      relook_ready[t] = i_ctl[t].valid && i_ctl[t].relook && !i_ctl[t].flight &&
          !i_ctl[t].preq && !i_cand_hold[t] && !i_ctl[t].rphase && !i_ctl[t].parked && met[t];
      // The I/O port sends a write's data once, at allocation, so the slot
      // keeps the write's own bytes and drops only the recalled ones
      slot_kept[t] = (i_info[t].op == OP_IO_WR_FULL) || (i_info[t].op == OP_IO_WR_PART);
    end
  end

  // The allocation, which comes late from the intake's pick, blocks the
  // pick only at the outputs, so the slot number never waits for it
  assign relook_first  = TRACKERS'(lowest_onehot(PICK_W'(relook_ready)));
  assign o_relook_pick = i_alloc_valid ? '0 : relook_first;
  assign o_clear_valid = !i_alloc_valid && ((relook_first & ~slot_kept) != '0);
  assign o_keep_valid  = !i_alloc_valid && ((relook_first & slot_kept) != '0);
  assign o_clear_trk   = trk_t'(lowest_index(PICK_W'(relook_ready)));

  // ---------------------------------------------------------------------
  // Completion, atomic start and I/O release, one of each a cycle. Nothing
  // but its own grant takes a ready tracker out of these states. The
  // completion arbiter picks from this cycle's readiness less the grant in
  // its register, and the registered grant clears the tracker, wakes its
  // successor and frees its id, so the arbiter stays off the paths into the
  // tracker state. The grants come in the same cycles as with the readiness
  // registered ahead of the arbiter. The atomic and I/O arbiters work on
  // last cycle's readiness less the grants since.
  // ---------------------------------------------------------------------
  tvec_t comp_pick;
  logic  comp_pick_valid;
  id_t   comp_pick_index;
  logic  comp_waiting;
  logic  ack_fast;
  tvec_t comp_grant_nxt;
  id_t   comp_index_nxt;
  pool_e comp_pool_nxt;
  logic  comp_amo_nxt;
  pool_t pick_pool;
  tvec_t comp_grant_r;
  logic  comp_fire_r;
  id_t   comp_index_r;
  pool_e comp_pool_r;
  logic  comp_amo_r;
  tvec_t amo_ready_r;
  tvec_t io_ready_r;
  logic  amo_valid;
  id_t   amo_index;
  logic  io_valid;
  id_t   io_index;

  // Completion on the COMP_ACK. It is taken only while no tracker waits
  // for the arbiter, so it never delays another completion, and the
  // tracker it names is ready in the next cycle with the ack in. The
  // waiting check reads registers, so the reply only selects at the end.
  assign comp_waiting = ((comp_ready & ~comp_grant_r) != '0);
  assign ack_fast = i_rsp_in_valid && (i_rsp_in.op == RSP_COMP_ACK) && !comp_waiting &&
      ((rsp_sel & rsp_expected_v & ack_ready) != '0);

  // The free's pool and atomic flag are selected with the grant, so the
  // free leaves from registers in the grant's own cycle
  always_comb begin
    pick_pool    = '0;
    comp_amo_nxt = 1'b0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      pick_pool = pick_pool | ({POOL_W{comp_pick[t]}} & POOL_W'(i_info[t].pool));
      comp_amo_nxt = comp_amo_nxt | (comp_pick[t] && (i_info[t].op == OP_ATOMIC));
    end
    comp_pool_nxt  = pool_e'(pick_pool);
    comp_grant_nxt = comp_pick;
    comp_index_nxt = comp_pick_index;
    if (ack_fast) begin
      comp_grant_nxt = rsp_sel;
      comp_index_nxt = rsp_id;
      comp_pool_nxt  = i_info[rsp_id].pool;
      comp_amo_nxt   = (i_info[rsp_id].op == OP_ATOMIC);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_grant_r <= '0;
      comp_fire_r  <= 1'b0;
      comp_index_r <= '0;
      comp_pool_r  <= POOL_C0;
      comp_amo_r   <= 1'b0;
      amo_ready_r  <= '0;
      io_ready_r   <= '0;
    end else begin
      comp_grant_r <= comp_grant_nxt;
      comp_fire_r  <= comp_pick_valid || ack_fast;
      comp_index_r <= comp_index_nxt;
      comp_pool_r  <= comp_pool_nxt;
      comp_amo_r   <= comp_amo_nxt;
      amo_ready_r  <= amo_ready & ~o_amo_grant & ~o_comp_grant;
      io_ready_r   <= io_ready & ~o_io_grant & ~o_comp_grant;
    end
  end

  pvh_arb_rr #(
      .N(TRACKERS)
  ) u_comp_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (comp_ready & ~comp_grant_r),
      .i_advance(1'b1),
      .o_grant  (comp_pick),
      .o_index  (comp_pick_index),
      .o_valid  (comp_pick_valid)
  );

  assign o_comp_grant = comp_grant_r;
  assign o_comp_fire = comp_fire_r;
  assign o_comp_id = trk_t'(comp_index_r);
  assign o_free_valid = comp_fire_r;
  assign o_free_trk = trk_t'(comp_index_r);
  assign o_free_pool = comp_pool_r;
  assign o_free_amo = comp_amo_r;

  pvh_arb_rr #(
      .N(TRACKERS)
  ) u_amo_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (amo_ready_r),
      .i_advance(1'b1),
      .o_grant  (o_amo_grant),
      .o_index  (amo_index),
      .o_valid  (amo_valid)
  );

  pvh_arb_rr #(
      .N(TRACKERS)
  ) u_io_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (io_ready_r),
      .i_advance(1'b1),
      .o_grant  (o_io_grant),
      .o_index  (io_index),
      .o_valid  (io_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_amo_go_valid <= 1'b0;
      o_amo_go <= '0;
      o_io_done_valid <= 1'b0;
      o_io_done_trk <= '0;
      o_io_done_err <= 1'b0;
    end else begin
      o_amo_go_valid <= amo_valid;
      o_amo_go <= '{
          trk: trk_t'(amo_index),
          amo: i_info[amo_index].amo,
          dword: i_info[amo_index].dword,
          src: i_info[amo_index].src,
          txn: i_info[amo_index].txn
      };
      o_io_done_valid <= io_valid;
      o_io_done_trk <= trk_t'(io_index);
      o_io_done_err <= i_ctl[io_index].error;
    end
  end

  // Fields other units use
  logic unused_rsp;
  assign unused_rsp = ^{i_rsp_in.dst, i_rsp_in.txn, i_rsp_in.qos, i_rsp_in.amo, i_rsp_in.acks};

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  tvec_t valid_v;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      valid_v[t] = i_ctl[t].valid;
    end
  end

  // A registered grant or readiness is still current when it takes effect
  a_comp_grant_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      comp_grant_r
  ) && (comp_fire_r == (comp_grant_r != '0)) && (!comp_fire_r || comp_grant_r[comp_index_r]));
  a_comp_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_comp_grant & ~comp_ready) == '0);
  a_amo_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_amo_grant & ~amo_ready) == '0);
  a_io_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_io_grant & ~io_ready) == '0);
  a_ack_fast_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_fast |-> !comp_pick_valid);
  a_comp_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_comp_grant & ~valid_v) == '0);

  // A look-up after a recovery either empties its slot or keeps the I/O
  // write's bytes
  a_relook_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_relook_pick != '0) == (o_clear_valid ^ o_keep_valid));
`endif

endmodule
