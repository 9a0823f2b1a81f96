// Simulation form of the pvh_tt proof, bound into the trackers. A model of
// the trackers follows the allocation register, passes let through D1,
// decisions and completion, and checks them against the properties of the
// proof. Lines with a bad address form no chains. A stashing write's
// tracker takes only its target's reply and completes only after that
// reply, the RESOLVE after a drop and its memory write hand-off.
module pvh_tt_sva
  import pvh_pkg::*;
  import pvh_tt_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SETS     = FULL_SETS
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_alloc_valid,
    input trk_req_t i_alloc,
    input trk_t     i_alloc_tracker,
    input logic     new_bad,
    input logic     [TRACKERS-1:0] bad_v,
    input trk_t     o_alloc_trk,
    input logic     o_alloc_avail,
    input logic     o_free_valid,
    input trk_t     o_free_trk,
    input pool_e    o_free_pool,
    input logic     o_free_amo,
    input logic     o_pass_valid,
    input logic     i_pass_ready,
    input pass_t    o_pass,
    input logic     o_pass_kill,
    input act_t     i_act,
    input logic     i_install_valid,
    input set_t     i_install_set,
    input way_t     i_install_way,
    input logic     i_way_free_valid,
    input set_t     i_way_free_set,
    input logic     i_vcrd_free,

    input logic    [TRACKERS-1:0] i_evt_full,
    input logic    [TRACKERS-1:0] i_evt_alu,
    input logic    [TRACKERS-1:0] i_evt_io,
    input logic    [TRACKERS-1:0] i_evt_wr,
    input logic    [TRACKERS-1:0] i_evt_stash_cancel,
    input logic                   o_stash_kept,
    input logic                   o_stash_dropped,
    input logic                   o_amo_go_valid,
    input amo_go_t                o_amo_go,
    input logic                   o_io_done_valid,
    input trk_t                   o_io_done_trk,

    // Tracker state for the progress and park checks
    input trk_ctl_t [TRACKERS-1:0] i_ctl,
    input logic     [TRACKERS-1:0] i_comp_ready,
    input logic     [TRACKERS-1:0] i_rsp_hit,
    input logic                    i_rsp_in_valid,
    input rsp_msg_t                i_rsp_in,
    input logic     [TRACKERS-1:0] i_relook_pick,
    input logic     [TRACKERS-1:0] i_comp_grant,

    // WB_DATA beats, the beats that are beat 1, the I/O release and the
    // drop of a beat beside a clean reply
    input logic [TRACKERS-1:0] i_evt_dat_beat,
    input logic [TRACKERS-1:0] i_evt_dat_in,
    input logic [TRACKERS-1:0] i_io_grant,
    input logic                o_beat_drop,
    input logic [TRACKERS-1:0] o_dat_expect
);

  // HEAD_WAIT is pvh_tt_pass's
  localparam int unsigned HEAD_WAIT = 4;
  localparam int unsigned OFFER_BOUND = TRACKERS * (HEAD_WAIT + 4) + 3;
  localparam int unsigned ID_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;

  typedef logic [TRACKERS-1:0] tvec_t;

  logic take_r;
  trk_t take_trk_r;
  pass_kind_e take_kind_r;
  logic served;
  tvec_t freeing;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= 1'b0;
      take_trk_r <= '0;
    end else begin
      take_r <= o_pass_valid && i_pass_ready;
      take_trk_r <= o_pass.trk;
      take_kind_r <= o_pass.kind;
    end
  end

  assign served = take_r && !o_pass_kill;

  always_comb begin
    freeing = '0;
    if (o_free_valid && (int'(o_free_trk) < TRACKERS)) begin
      freeing[o_free_trk] = 1'b1;
    end
  end

  // Tracker model
  tvec_t      live_r;
  tvec_t      active_r;
  tvec_t      flight_r;
  pass_kind_e kind_r    [TRACKERS];
  tvec_t      older_r   [TRACKERS];
  line_addr_t line_r    [TRACKERS];
  trk_op_e    op_r      [TRACKERS];
  pool_e      pool_r    [TRACKERS];
  int         wait_r    [TRACKERS];
  tvec_t      head_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r   <= '0;
      active_r <= '0;
      flight_r <= '0;
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        older_r[t] <= '0;
        wait_r[t]  <= 0;
      end
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (i_alloc_valid && (i_alloc_tracker == trk_t'(t))) begin
          live_r[t]   <= 1'b1;
          active_r[t] <= 1'b0;
          flight_r[t] <= 1'b0;
          line_r[t]   <= i_alloc.addr;
          op_r[t]     <= i_alloc.op;
          pool_r[t]   <= i_alloc.pool;
          for (int unsigned u = 0; u < TRACKERS; u++) begin
            older_r[t][u] <= live_r[u] && !freeing[u] && (line_r[u] == i_alloc.addr) && !new_bad;
          end
        end else begin
          if (freeing[t]) begin
            live_r[t]   <= 1'b0;
            active_r[t] <= 1'b0;
          end
          if (served && (take_trk_r == trk_t'(t))) begin
            active_r[t] <= 1'b1;
            flight_r[t] <= 1'b1;
            kind_r[t]   <= take_kind_r;
          end else if (i_act.valid && (i_act.trk == trk_t'(t))) begin
            flight_r[t] <= 1'b0;
          end
          older_r[t] <= older_r[t] & ~freeing;
        end
        if (!head_wait[t] || (i_alloc_valid && (i_alloc_tracker == trk_t'(t)))) begin
          wait_r[t] <= 0;
        end else if (i_pass_ready) begin
          wait_r[t] <= wait_r[t] + 1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      head_wait[t] = live_r[t] && !active_r[t] && ((older_r[t] & live_r & ~freeing) == '0) &&
          !(o_pass_valid && (o_pass.trk == trk_t'(t)));
    end
  end

  // Served pass against older and active trackers of its line
  function automatic logic serve_older();
    for (int unsigned u = 0; u < TRACKERS; u++) begin
      if ((trk_t'(u) != take_trk_r) && live_r[u] && !freeing[u] && older_r[take_trk_r][u]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic serve_peer();
    for (int unsigned u = 0; u < TRACKERS; u++) begin
      if ((trk_t'(u) != take_trk_r) && live_r[u] && !freeing[u] && active_r[u] &&
          (line_r[u] == line_r[take_trk_r])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Checks read from the model through signals, so the assertions sample
  // the model as they sample the ports
  logic older_bad;
  logic peer_bad;

  always_comb begin
    older_bad = served && serve_older();
    peer_bad  = served && !bad_v[take_trk_r] && serve_peer();
  end

  // Allocation of a free tracker, completion of a live one, once each
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_avail |-> (int'(o_alloc_trk) < TRACKERS) &&
                        (!live_r[o_alloc_trk] || freeing[o_alloc_trk]));
  a_free_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_valid |-> (int'(o_free_trk) < TRACKERS) && live_r[o_free_trk]);
  a_free_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_valid |-> (o_free_pool == pool_r[o_free_trk]) &&
                       (o_free_amo == (op_r[o_free_trk] == OP_ATOMIC)));

  // Nothing from the pipeline can still arrive for a freed tracker
  a_free_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_valid |-> !flight_r[o_free_trk] && !(served && (take_trk_r == o_free_trk)));

  // Passes carry a live tracker's own request, or the allocation
  // register's
  a_pass_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid |->
      (live_r[o_pass.trk] && (o_pass.addr == line_r[o_pass.trk]) &&
       (o_pass.op == op_r[o_pass.trk])) ||
      (i_alloc_valid && (o_pass.trk == i_alloc_tracker) && (o_pass.addr == i_alloc.addr) &&
       (o_pass.op == i_alloc.op)));

  // One tracker served per good line, in allocation order
  a_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !older_bad);
  a_line_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !peer_bad);

  // The pipeline as the proof assumes it: a decision only for a pass in
  // flight, and none that waits for replies after a RESOLVE or RECOVER pass
  a_act_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act.valid |-> (int'(i_act.trk) < TRACKERS) && flight_r[i_act.trk]);
  a_act_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act.valid && (kind_r[i_act.trk] != PASS_LOOKUP) |-> !i_act.need.replies && !i_act.recover);

  // The other units as the proof assumes them: an atomic executes only
  // after it started, and a slot is released only after its I/O operation
  // ended
  tvec_t amo_started_r;
  tvec_t io_ended_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      amo_started_r <= '0;
      io_ended_r <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (i_alloc_valid && (i_alloc_tracker == trk_t'(t))) begin
          amo_started_r[t] <= 1'b0;
          io_ended_r[t] <= 1'b0;
        end else begin
          if (o_amo_go_valid && (o_amo_go.trk == trk_t'(t))) begin
            amo_started_r[t] <= 1'b1;
          end
          if (o_io_done_valid && (o_io_done_trk == trk_t'(t))) begin
            io_ended_r[t] <= 1'b1;
          end
        end
      end
    end
  end

  a_evt_alu :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_evt_alu & ~amo_started_r) == '0);

  // Stashing and the memory write, as the proof models them: the final
  // pass that sets need.stash, the reply from the target named by the
  // allocation's hint or a cancel from the data buffer, the RESOLVE that a
  // drop owes, and the memory write need and its hand-off
  logic [STASH_TGT_W-1:0] target_r[TRACKERS];
  tvec_t stash_had_r;
  tvec_t stash_wait_r;
  tvec_t stash_owed_r;
  tvec_t mem_need_r;
  tvec_t mem_done_r;
  tvec_t stash_accept;
  logic rsp_stash;
  logic act_final;
  logic act_io_write;

  assign rsp_stash = (i_rsp_in.op == RSP_STASH_KEPT) || (i_rsp_in.op == RSP_STASH_DROPPED);
  assign act_final = i_act.valid && !i_act.park && !i_act.replay;
  assign act_io_write = (op_r[i_act.trk] == OP_IO_WR_FULL) || (op_r[i_act.trk] == OP_IO_WR_PART);

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      stash_accept[t] = i_rsp_in_valid && rsp_stash && (i_rsp_in.trk == trk_t'(t)) &&
          stash_wait_r[t] && (target_r[t] == STASH_TGT_W'(i_rsp_in.src));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_had_r  <= '0;
      stash_wait_r <= '0;
      stash_owed_r <= '0;
      mem_need_r   <= '0;
      mem_done_r   <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (i_alloc_valid && (i_alloc_tracker == trk_t'(t))) begin
          target_r[t]     <= i_alloc.hint.target;
          stash_had_r[t]  <= 1'b0;
          stash_wait_r[t] <= 1'b0;
          stash_owed_r[t] <= 1'b0;
          mem_need_r[t]   <= 1'b0;
          mem_done_r[t]   <= 1'b0;
        end else begin
          if (act_final && (i_act.trk == trk_t'(t))) begin
            if (i_act.need.stash) begin
              stash_had_r[t]  <= 1'b1;
              stash_wait_r[t] <= 1'b1;
            end
            if (stash_owed_r[t]) begin
              stash_owed_r[t] <= 1'b0;
            end
          end
          if (stash_accept[t] || i_evt_stash_cancel[t]) begin
            stash_wait_r[t] <= 1'b0;
            if (i_evt_stash_cancel[t] || (i_rsp_in.op == RSP_STASH_DROPPED)) begin
              stash_owed_r[t] <= 1'b1;
            end
          end
          if (i_relook_pick[t]) begin
            mem_need_r[t] <= 1'b0;
            mem_done_r[t] <= 1'b0;
          end else begin
            if (act_final && (i_act.trk == trk_t'(t)) && i_act.need.mem_wr) begin
              mem_need_r[t] <= 1'b1;
            end
            if (i_evt_wr[t]) begin
              mem_done_r[t] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // The pipeline and the data buffer as the proof assumes them: the final
  // pass of a stashing I/O write waits for no replies, once per tracker, a
  // RESOLVE after a drop asks for nothing, an I/O write never waits for an
  // atomic, and a cancel comes only while the reply is awaited
  a_act_stash_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_final && i_act.need.stash |->
      !i_act.need.replies && !i_act.recover && (kind_r[i_act.trk] != PASS_RECOVER) &&
      !stash_had_r[i_act.trk] && act_io_write);
  a_act_io_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act.valid && act_io_write |-> !i_act.need.alu && !i_act.need.operand);
  a_act_drop_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_final && stash_owed_r[i_act.trk] |->
      (i_act.need == '0) && !i_act.fwd_valid && !i_act.rsp_valid && !i_act.recover);
  a_stash_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_evt_stash_cancel & ~(stash_wait_r & ~stash_accept)) == '0);

  // The unit takes exactly the stash replies the model awaits and reports
  // each once, and frees a tracker only after its stash reply, the RESOLVE
  // after a drop and its memory write hand-off
  a_stash_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_in_valid && rsp_stash |-> (i_rsp_hit == stash_accept));
  a_stash_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ##1 (o_stash_kept == $past((stash_accept != '0) && (i_rsp_in.op == RSP_STASH_KEPT))) &&
      (o_stash_dropped == $past((stash_accept != '0) && (i_rsp_in.op == RSP_STASH_DROPPED))));
  a_free_stash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_valid |-> !stash_wait_r[o_free_trk] && !stash_owed_r[o_free_trk]);
  a_free_mem_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_valid |-> !mem_need_r[o_free_trk] || mem_done_r[o_free_trk]);
  a_evt_io :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_evt_io & ~io_ended_r) == '0);

  a_act_park_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act.valid && i_act.park |-> i_act.park_on inside {PARK_FILL, PARK_WAY, PARK_VCRD});

  // A tracker at the head of its line is offered within the bound, counted
  // in cycles with D0 ready
  for (genvar t = 0; t < TRACKERS; t++) begin : g_offer
    a_head_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[t] <= OFFER_BOUND);
  end

  // Progress once the replies are in: the RESOLVE or RECOVER pass is asked
  // for in the next cycle, any pass request is offered within the bound,
  // and a tracker whose needs are all met is granted completion within
  // TRACKERS cycles and freed in the next
  localparam int unsigned COMP_BOUND = TRACKERS;

  int pass_wait_r[TRACKERS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        pass_wait_r[t] <= 0;
      end
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (!(i_ctl[t].valid && i_ctl[t].preq && !i_ctl[t].blocked) ||
            (o_pass_valid && (o_pass.trk == trk_t'(t)))) begin
          pass_wait_r[t] <= 0;
        end else if (i_pass_ready) begin
          pass_wait_r[t] <= pass_wait_r[t] + 1;
        end
      end
    end
  end

  // Parked passes: the model parks a tracker on its decision and wakes it
  // on the first matching install, way release or victim credit
  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;

  tvec_t             parked_r;
  park_e             park_on_r [TRACKERS];
  logic  [SET_W-1:0] park_set_r[TRACKERS];
  way_t              park_way_r[TRACKERS];
  tvec_t             woken;

  function automatic logic wakes(park_e on, logic [SET_W-1:0] set, way_t way);
    unique case (on)
      PARK_FILL:
      return i_install_valid && (set == i_install_set[SET_W-1:0]) && (way == i_install_way);
      PARK_WAY: return i_way_free_valid && (set == i_way_free_set[SET_W-1:0]);
      PARK_VCRD: return i_vcrd_free;
      default: return 1'b0;
    endcase
  endfunction

  logic act_park;
  logic act_wake;

  // Read ahead: the park that reads the line, its full event and the
  // served decision that uses or drops it
  tvec_t ahead_r;
  tvec_t ahead_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r    <= '0;
      ahead_in_r <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (i_alloc_valid && (i_alloc_tracker == trk_t'(t))) begin
          ahead_r[t]    <= 1'b0;
          ahead_in_r[t] <= 1'b0;
        end else if (i_act.valid && (i_act.trk == trk_t'(t)) && !i_act.replay) begin
          ahead_r[t]    <= i_act.park ? (ahead_r[t] || i_act.mem_rd) : 1'b0;
          ahead_in_r[t] <= i_act.park && !i_act.mem_rd && ahead_in_r[t];
        end else if (ahead_r[t] && i_evt_full[t]) begin
          ahead_in_r[t] <= 1'b1;
        end
      end
    end
  end

  assign act_park = i_act.valid && !i_act.replay && i_act.park;
  assign act_wake = wakes(i_act.park_on, i_act.park_set[SET_W-1:0], i_act.park_way);

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      woken[t] = (parked_r[t] && wakes(park_on_r[t], park_set_r[t], park_way_r[t])) ||
          (act_park && (i_act.trk == trk_t'(t)) && act_wake);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (act_park && (i_act.trk == trk_t'(t))) begin
          parked_r[t]   <= !act_wake;
          park_on_r[t]  <= i_act.park_on;
          park_set_r[t] <= i_act.park_set[SET_W-1:0];
          park_way_r[t] <= i_act.park_way;
        end else if (woken[t]) begin
          parked_r[t] <= 1'b0;
        end
      end
    end
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : g_progress
    a_resolve_asked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ctl[t].valid && i_ctl[t].rphase && i_rsp_hit[t] && (i_rsp_in.op != RSP_COMP_ACK) &&
        ((i_ctl[t].pending & ~(agent_vec_t'(1) << i_rsp_in.src)) == '0)
        |=> i_ctl[t].preq && !i_ctl[t].rphase && (i_ctl[t].pkind != PASS_LOOKUP));
    a_done_pass_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_wait_r[t] <= OFFER_BOUND);
    a_done_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_comp_ready[t] |->
        ##[0:COMP_BOUND] i_comp_grant[t] && o_free_valid && (o_free_trk == trk_t'(t)));

    a_park_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        parked_r[t] |-> i_ctl[t].parked && !i_ctl[t].preq && !flight_r[t] &&
                        !(o_pass_valid && (o_pass.trk == trk_t'(t))) &&
                        !(served && (take_trk_r == trk_t'(t))));
    a_park_replay :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        woken[t] |=> !i_ctl[t].parked && (i_ctl[t].preq || (ahead_r[t] && !ahead_in_r[t])));

    // Read ahead: nothing of the tracker moves before its line is in, the
    // replay follows the full event, and no completion meets the read
    a_ahead_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ahead_r[t] && !ahead_in_r[t] |->
        !i_ctl[t].preq && !flight_r[t] && !(o_pass_valid && (o_pass.trk == trk_t'(t))) &&
        !(served && (take_trk_r == trk_t'(t))) && !i_comp_grant[t]);
    a_ahead_replay :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ctl[t].ahead_wait && i_evt_full[t] |=> i_ctl[t].preq && !i_ctl[t].ahead_wait);
    a_ahead_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_ctl[t].ahead == ahead_r[t]) && (!i_ctl[t].ahead_wait || (ahead_r[t] && !ahead_in_r[t])));
  end

  // A beat dropped beside a clean reply was for the reply's tracker, which
  // takes no data in the cycle of the drop
  tvec_t           beat_r;
  logic [ID_W-1:0] rsp_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else begin
      beat_r <= i_evt_dat_beat;
    end
    rsp_id_r <= i_rsp_in.trk[ID_W-1:0];
  end

  a_beat_drop_unwaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_drop |-> beat_r[rsp_id_r] && !o_dat_expect[rsp_id_r]);

  // Beats of a data reply, by beat, from the allocation or the look-up
  // after a recovery. An agent may send beat 1 ahead of beat 0, and a
  // tracker whose reply carried data neither completes, nor looks up again,
  // nor releases its I/O operation before both beats are in.
  logic [BEATS-1:0] beats_r[TRACKERS];

  always_ff @(posedge i_clk) begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (!i_rst_n || (i_alloc_valid && (i_alloc_tracker == trk_t'(t))) || i_relook_pick[t]) begin
        beats_r[t] <= '0;
      end else if (i_ctl[t].valid && i_evt_dat_beat[t]) begin
        beats_r[t][i_evt_dat_in[t]] <= 1'b1;
      end
    end
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : g_beats
    a_beats_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ctl[t].valid |-> (i_ctl[t].dat_beats == beats_r[t]));
    a_free_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_comp_grant[t] && i_ctl[t].rdata |-> (beats_r[t] == '1));
    a_relook_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_relook_pick[t] && i_ctl[t].rdata |-> (beats_r[t] == '1));
    a_io_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_io_grant[t] && i_ctl[t].rdata |-> (beats_r[t] == '1));
  end

endmodule

bind pvh_tt pvh_tt_sva #(
    .TRACKERS(TRACKERS),
    .SETS    (SETS)
) u_tt_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_alloc_valid   (i_alloc_valid),
    .i_alloc         (i_alloc),
    .i_alloc_tracker (i_alloc_tracker),
    .new_bad         (new_bad),
    .bad_v           (bad_v),
    .o_alloc_trk     (o_alloc_trk),
    .o_alloc_avail   (o_alloc_avail),
    .o_free_valid    (o_free_valid),
    .o_free_trk      (o_free_trk),
    .o_free_pool     (o_free_pool),
    .o_free_amo      (o_free_amo),
    .o_pass_valid    (o_pass_valid),
    .i_pass_ready    (i_pass_ready),
    .o_pass          (o_pass),
    .o_pass_kill     (o_pass_kill),
    .i_act           (i_act),
    .i_install_valid (i_install_valid),
    .i_install_set   (i_install_set),
    .i_install_way   (i_install_way),
    .i_way_free_valid(i_way_free_valid),
    .i_way_free_set  (i_way_free_set),
    .i_vcrd_free     (i_vcrd_free),
    .i_evt_full      (i_evt_full),
    .i_evt_alu       (i_evt_alu),
    .i_evt_io        (i_evt_io),
    .i_evt_wr        (i_evt_wr),
    .i_evt_stash_cancel(i_evt_stash_cancel),
    .o_stash_kept    (o_stash_kept),
    .o_stash_dropped (o_stash_dropped),
    .o_amo_go_valid  (o_amo_go_valid),
    .o_amo_go        (o_amo_go),
    .o_io_done_valid (o_io_done_valid),
    .o_io_done_trk   (o_io_done_trk),
    .i_ctl           (ctl_r),
    .i_comp_ready    (u_done.comp_ready),
    .i_rsp_hit       (rsp_hit),
    .i_rsp_in_valid  (i_rsp_in_valid),
    .i_rsp_in        (i_rsp_in),
    .i_relook_pick   (relook_pick),
    .i_comp_grant    (comp_grant),
    .i_evt_dat_beat  (i_evt_dat_beat),
    .i_evt_dat_in    (i_evt_dat_in),
    .i_io_grant      (io_grant),
    .o_beat_drop     (o_beat_drop),
    .o_dat_expect    (o_dat_expect)
);
