// Formal harness of pvh_tt at 4 trackers and 2 agents, with every request
// on one of two lines: line 0 is good, so that wait chains form, and line 1
// belongs to another slice. The harness plays the intake's pick and
// allocation register. The pipeline is a free input held to its rules: a
// decision comes back only for a pass that D0 took and D1 did not kill. A
// pass counts as served once D1 let it through, and the model checks that
// served passes of the good line follow allocation order and that a
// tracker is allocated and freed exactly once. A stashing write's tracker
// takes only its target's reply, and completes only after that reply, the
// RESOLVE after a drop and its memory write hand-off.
module fv_tt
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS   = 2,
    parameter int unsigned TRACKERS = 4,
    parameter int unsigned SETS     = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_pick,
    input trk_req_t i_alloc,

    input logic i_pass_ready,
    input act_t i_act,

    input logic i_install_valid,
    input set_t i_install_set,
    input way_t i_install_way,
    input logic i_way_free_valid,
    input set_t i_way_free_set,
    input logic i_vcrd_free,

    input logic     i_rsp_in_valid,
    input rsp_msg_t i_rsp_in,

    input logic [TRACKERS-1:0] i_evt_full,
    input logic [TRACKERS-1:0] i_evt_wr,
    input logic [TRACKERS-1:0] i_evt_fwd,
    input logic [TRACKERS-1:0] i_evt_rsp,
    input logic [TRACKERS-1:0] i_evt_operand,
    input logic [TRACKERS-1:0] i_evt_alu,
    input logic [TRACKERS-1:0] i_evt_io,
    input logic [TRACKERS-1:0] i_evt_dat_in,

    input logic   [TRACKERS-1:0] i_evt_dat_beat,
    input agent_t                i_dat_beat_src,

    input logic [TRACKERS-1:0] i_evt_stash_cancel,

    input logic [15:0] i_timeout
);

  localparam int unsigned ID_W = $clog2(TRACKERS);
  localparam int unsigned WAIT_W = 6;
  // Cycles with D0 ready within which a tracker at the head of its line, or
  // any pass request, is offered to D0. HEAD_WAIT is pvh_tt_pass's. Every
  // pass of the harness is in one set, the worst case for the set masks.
  localparam int unsigned HEAD_WAIT = 4;
  localparam int unsigned OFFER_BOUND = TRACKERS * (HEAD_WAIT + 4) + 3;

  typedef logic [ID_W-1:0] id_t;
  typedef logic [TRACKERS-1:0] tvec_t;

  // ---------------------------------------------------------------------
  // Reset in the first cycle, and at any time later
  // ---------------------------------------------------------------------
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Timeout register keeps its value
  logic [15:0] timeout_r;

  always_ff @(posedge i_clk) begin
    timeout_r <= timeout_r;
  end

  // Line 0 is in range and outside the carve-out, line 1 has the wrong
  // slice bits
  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.timeout = timeout_r;
    cfg.dir_blocks = 32'd1;
    cfg.dir_base = axi_addr_t'(64'h1000_0000);
  end

  function automatic logic line_bad(line_addr_t line);
    return line[0];
  endfunction

  // The unit's registered copies of the configuration settle within three
  // cycles of reset, before the first allocation
  logic [1:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (settle_r != 2'd3) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  // Allocation register of the intake
  logic i_alloc_valid;
  trk_req_t alloc_r;
  trk_t alloc_tracker_r;

  // ---------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------
  trk_t alloc_trk;
  logic alloc_avail;
  logic free_valid;
  trk_t free_trk;
  pool_e free_pool;
  logic free_amo;
  logic pass_valid;
  pass_t pass;
  logic pass_kill;
  logic amo_go_valid;
  logic io_done_valid;
  trk_t io_done_trk;
  amo_go_t amo_go;
  logic stash_kept;
  logic stash_dropped;
  logic [TRACKERS-1:0] dat_expect;
  logic beat_drop;

  pvh_tt #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS),
      .SETS    (SETS)
  ) u_tt (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_pick            (i_pick),
      .o_alloc_trk       (alloc_trk),
      .o_alloc_avail     (alloc_avail),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc           (alloc_r),
      .i_alloc_tracker   (alloc_tracker_r),
      .o_free_valid      (free_valid),
      .o_free_trk        (free_trk),
      .o_free_pool       (free_pool),
      .o_free_amo        (free_amo),
      .o_pass_valid      (pass_valid),
      .i_pass_ready      (i_pass_ready),
      .o_pass            (pass),
      .o_pass_kill       (pass_kill),
      .o_pass_bad        (),
      .i_act             (i_act),
      .i_install_valid   (i_install_valid),
      .i_install_set     (i_install_set),
      .i_install_way     (i_install_way),
      .i_way_free_valid  (i_way_free_valid),
      .i_way_free_set    (i_way_free_set),
      .i_vcrd_free       (i_vcrd_free),
      .i_rsp_in_valid    (i_rsp_in_valid),
      .i_rsp_in          (i_rsp_in),
      .i_evt_full        (i_evt_full),
      .i_evt_wr          (i_evt_wr),
      .i_evt_fwd         (i_evt_fwd),
      .i_evt_rsp         (i_evt_rsp),
      .i_evt_operand     (i_evt_operand),
      .i_evt_alu         (i_evt_alu),
      .i_evt_io          (i_evt_io),
      .i_evt_dat_in      (i_evt_dat_in),
      .i_evt_dat_beat    (i_evt_dat_beat),
      .i_dat_beat_src    (i_dat_beat_src),
      .i_evt_stash_cancel(i_evt_stash_cancel),
      .o_dat_expect      (dat_expect),
      .o_beat_drop       (beat_drop),
      .o_amo_go_valid    (amo_go_valid),
      .o_amo_go          (amo_go),
      .o_io_done_valid   (io_done_valid),
      .o_io_done_trk     (io_done_trk),
      .o_io_done_err     (),
      .o_stash_kept      (stash_kept),
      .o_stash_dropped   (stash_dropped),
      .o_clear_valid     (),
      .o_keep_valid      (),
      .o_clear_trk       (),
      .o_err             (),
      .o_err_cnt         ()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i_alloc_valid <= 1'b0;
    end else begin
      i_alloc_valid <= i_pick;
    end
    if (i_pick) begin
      alloc_r <= i_alloc;
      alloc_tracker_r <= alloc_trk;
    end
  end

  // ---------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------
  logic take;
  logic take_r;
  id_t  take_trk_r;
  logic served;
  id_t  alloc_id;
  id_t  free_id;
  id_t  pass_id;
  id_t  act_id;

  assign take     = pass_valid && i_pass_ready;
  assign alloc_id = alloc_tracker_r[ID_W-1:0];
  assign free_id  = free_trk[ID_W-1:0];
  assign pass_id  = pass.trk[ID_W-1:0];
  assign act_id   = i_act.trk[ID_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= 1'b0;
      take_trk_r <= '0;
    end else begin
      take_r <= take;
      take_trk_r <= pass_id;
    end
  end

  // D1 lets the pass taken last cycle through
  assign served = take_r && !pass_kill;

  // ---------------------------------------------------------------------
  // Model of the trackers
  // ---------------------------------------------------------------------
  tvec_t                                 live_r;  // allocated, not yet freed
  tvec_t                                 active_r;  // had a pass served
  tvec_t                                 flight_r;  // pass served, decision not yet back
  pass_kind_e [TRACKERS-1:0]             kind_r;  // kind of the pass in flight
  pass_kind_e                            take_kind_r;
  tvec_t      [TRACKERS-1:0]             older_r;  // older live trackers of the same line
  line_addr_t [TRACKERS-1:0]             line_r;
  trk_op_e    [TRACKERS-1:0]             op_r;
  pool_e      [TRACKERS-1:0]             pool_r;
  logic       [TRACKERS-1:0][WAIT_W-1:0] wait_r;

  logic                                  alloc_new;
  tvec_t                                 freeing;
  tvec_t                                 chained_r;  // allocated behind an older tracker

  assign alloc_new = i_alloc_valid;

  // The free leaves with the registered grant, in the cycle before the
  // tracker's state is cleared, so the model drops the tracker a cycle
  // after the free, together with the unit
  logic free_seen_r;
  id_t  free_seen_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_seen_r    <= 1'b0;
      free_seen_id_r <= '0;
    end else begin
      free_seen_r    <= free_valid;
      free_seen_id_r <= free_id;
    end
  end

  always_comb begin
    freeing = '0;
    freeing[free_seen_id_r] = free_seen_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r   <= '0;
      active_r <= '0;
      flight_r <= '0;
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        older_r[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (alloc_new && (alloc_id == id_t'(t))) begin
          live_r[t]   <= 1'b1;
          active_r[t] <= 1'b0;
          flight_r[t] <= 1'b0;
          for (int unsigned u = 0; u < TRACKERS; u++) begin
            older_r[t][u] <= live_r[u] && !freeing[u] && (line_r[u] == alloc_r.addr) &&
                !line_bad(alloc_r.addr);
          end
        end else begin
          if (freeing[t]) begin
            live_r[t]   <= 1'b0;
            active_r[t] <= 1'b0;
          end
          if (served && (take_trk_r == id_t'(t))) begin
            active_r[t] <= 1'b1;
            flight_r[t] <= 1'b1;
          end else if (i_act.valid && (act_id == id_t'(t))) begin
            flight_r[t] <= 1'b0;
          end
          older_r[t] <= older_r[t] & ~freeing;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (alloc_new && (alloc_id == id_t'(t))) begin
        chained_r[t] <= 1'b0;
        for (int unsigned u = 0; u < TRACKERS; u++) begin
          if (live_r[u] && !freeing[u] && (line_r[u] == alloc_r.addr) &&
              !line_bad(alloc_r.addr)) begin
            chained_r[t] <= 1'b1;
          end
        end
        line_r[t] <= alloc_r.addr;
        op_r[t]   <= alloc_r.op;
        pool_r[t] <= alloc_r.pool;
      end
    end
  end

  // Kind of each pass that D1 lets through
  always_ff @(posedge i_clk) begin
    take_kind_r <= pass.kind;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (served && (take_trk_r == id_t'(t))) begin
        kind_r[t] <= take_kind_r;
      end
    end
  end

  // Atomics started and I/O operations ended, until the tracker is
  // allocated again
  tvec_t amo_started_r;
  tvec_t io_ended_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      amo_started_r <= '0;
      io_ended_r <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (alloc_new && (alloc_id == id_t'(t))) begin
          amo_started_r[t] <= 1'b0;
          io_ended_r[t] <= 1'b0;
        end else begin
          if (amo_go_valid && (amo_go.trk == trk_t'(t))) begin
            amo_started_r[t] <= 1'b1;
          end
          if (io_done_valid && (io_done_trk == trk_t'(t))) begin
            io_ended_r[t] <= 1'b1;
          end
        end
      end
    end
  end

  // Cycles a tracker at the head of its line has waited, with D0 ready,
  // for its first pass
  tvec_t head_wait;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      head_wait[t] = live_r[t] && !active_r[t] && ((older_r[t] & live_r & ~freeing) == '0) &&
          !(pass_valid && (pass_id == id_t'(t)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        wait_r[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (!head_wait[t] || (alloc_new && (alloc_id == id_t'(t)))) begin
          wait_r[t] <= '0;
        end else if (i_pass_ready && (wait_r[t] != '1)) begin
          wait_r[t] <= wait_r[t] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Unit state as the model sees it, for the induction. The unit frees a
  // tracker a cycle before it reports the completion, and marks a pass in
  // flight a cycle before D1 lets it through.
  // ---------------------------------------------------------------------
  tvec_t dut_valid;
  tvec_t dut_blocked;
  tvec_t dut_tail;
  tvec_t dut_flight;
  tvec_t dut_bad;
  tvec_t in_register;
  tvec_t older_live[TRACKERS];
  logic h_live_ok;
  logic h_info_ok;
  logic h_free_list_ok;
  logic h_flight_ok;
  logic h_cand_ok;
  logic h_one_pass_ok;
  logic h_order_ok;
  logic h_chain_ok;
  logic h_tail_ok;
  logic h_new_ok;
  logic h_shape_ok;

  always_comb begin
    h_shape_ok = (!i_alloc_valid || ((alloc_tracker_r < trk_t'(TRACKERS)) &&
                                     (alloc_r.addr[LINE_W-1:1] == '0) &&
                                     (alloc_r.op <= OP_RECOVER) && (alloc_r.pool <= POOL_RAS))) &&
        (u_tt.u_pass.pick_valid_r ?
         ((u_tt.u_pass.pick_r != '0) &&
          ((u_tt.u_pass.pick_r & (u_tt.u_pass.pick_r - 1'b1)) == '0)) :
         (u_tt.u_pass.pick_r == '0));
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      h_shape_ok = h_shape_ok && (u_tt.ctl_r[t].pred < trk_t'(TRACKERS)) &&
          (!u_tt.u_pass.pick_r[t] || (u_tt.ctl_r[t].valid && u_tt.ctl_r[t].preq &&
                                      !u_tt.ctl_r[t].blocked));
    end
  end

  always_comb begin
    logic [2:0] seen;
    id_t cand_id;
    cand_id = u_tt.u_pass.cand_r.trk[ID_W-1:0];
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      dut_valid[t] = u_tt.ctl_r[t].valid;
      dut_blocked[t] = u_tt.ctl_r[t].blocked;
      dut_tail[t] = u_tt.ctl_r[t].tail;
      dut_flight[t] = u_tt.ctl_r[t].flight;
      dut_bad[t] = u_tt.u_alloc.bad_r[t];
      in_register[t] = i_alloc_valid && (alloc_id == id_t'(t));
      older_live[t] = older_r[t] & live_r & ~freeing;
    end

    h_live_ok = 1'b1;
    h_info_ok = 1'b1;
    h_free_list_ok = (u_tt.u_alloc.fl_wr_r == (u_tt.u_alloc.fl_rd_r + id_t'(u_tt.u_alloc.fl_cnt_r))) &&
        (u_tt.u_alloc.fl_cnt_r <= 3'(TRACKERS)) && (!u_tt.o_free_valid || (free_trk < trk_t'(TRACKERS)));
    h_flight_ok = 1'b1;
    h_cand_ok = !u_tt.u_pass.cand_valid_r || ((u_tt.u_pass.cand_r.trk < trk_t'(TRACKERS)) && dut_valid[cand_id] &&
        live_r[cand_id] && (u_tt.u_pass.cand_r.addr == line_r[cand_id]) &&
        (u_tt.u_pass.cand_r.op == op_r[cand_id]) &&
        (u_tt.u_pass.cand_doomed_r ? (!active_r[cand_id] && !u_tt.u_pass.cand_bad_r &&
                                      (u_tt.u_pass.cand_r.kind == PASS_LOOKUP)) :
                                     !dut_blocked[cand_id]) &&
        (!u_tt.u_pass.cand_bad_r || dut_bad[cand_id]) &&
        (!u_tt.u_pass.cand_r.bad_addr || dut_bad[cand_id]));
    h_one_pass_ok = (!u_tt.u_pass.kill_r || take_r) && (!u_tt.u_pass.bad_r || take_r);
    h_order_ok = 1'b1;
    h_chain_ok = 1'b1;
    h_tail_ok = 1'b1;
    h_new_ok = 1'b1;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      logic in_flight_pass;
      logic hold;
      // Model and unit agree on who is live
      h_live_ok = h_live_ok && (live_r[t] == (dut_valid[t] || freeing[t])) &&
          !(dut_valid[t] && freeing[t]) && !(in_register[t] && (live_r[t] || dut_valid[t]));
      if (dut_valid[t]) begin
        h_info_ok = h_info_ok && (u_tt.u_alloc.line_r[t] == line_r[t]) &&
            (u_tt.u_alloc.info_r[t].op == op_r[t]) && (u_tt.u_alloc.info_r[t].pool == pool_r[t]) &&
            (dut_bad[t] == line_bad(line_r[t])) && !(dut_bad[t] && dut_tail[t]);
      end
      // Each free tracker once in the free list or its head, no live one
      seen = 3'(u_tt.u_alloc.head_valid_r && (u_tt.u_alloc.head_r == id_t'(t)));
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if (3'(i) < u_tt.u_alloc.fl_cnt_r) begin
          seen = seen + 3'(u_tt.u_alloc.fl_mem_r[u_tt.u_alloc.fl_rd_r+id_t'(i)] == id_t'(t));
        end
      end
      h_free_list_ok = h_free_list_ok &&
          (seen == ((dut_valid[t] || in_register[t]) ? 3'd0 : 3'd1));
      // Passes in flight
      in_flight_pass = served && (take_trk_r == id_t'(t));
      hold = u_tt.u_pass.cand_valid_r && (u_tt.u_pass.cand_r.trk == trk_t'(t)) && !u_tt.u_pass.cand_doomed_r;
      h_flight_ok = h_flight_ok && (dut_flight[t] == (flight_r[t] || in_flight_pass)) &&
          (!flight_r[t] || (kind_r[t] == u_tt.ctl_r[t].pkind)) &&
          (!in_flight_pass || (take_kind_r == u_tt.ctl_r[t].pkind)) &&
          (!hold || (u_tt.u_pass.cand_r.kind == u_tt.ctl_r[t].pkind)) &&
          !(flight_r[t] && in_flight_pass) && (!flight_r[t] || (dut_valid[t] && active_r[t])) &&
          (!active_r[t] || (live_r[t] && !dut_blocked[t]));
      h_one_pass_ok = h_one_pass_ok &&
          ((3'(u_tt.ctl_r[t].preq) + 3'(hold) + 3'(dut_flight[t]) + 3'(u_tt.ctl_r[t].parked)) <=
           3'd1) &&
          (!dut_blocked[t] || (!u_tt.ctl_r[t].preq && !dut_flight[t] && !u_tt.ctl_r[t].parked)) &&
          (dut_valid[t] || (!u_tt.ctl_r[t].preq && !dut_flight[t] && !u_tt.ctl_r[t].parked &&
                            !dut_blocked[t] && !flight_r[t]));
      // Older trackers: same line, live, allocated earlier, all of them
      for (int unsigned u = 0; u < TRACKERS; u++) begin
        if (older_r[t][u]) begin
          h_order_ok = h_order_ok && live_r[t] && live_r[u] && (u != t) && !older_r[u][t] &&
              (line_r[u] == line_r[t]);
        end
        if ((u != t) && live_r[t] && live_r[u] && !freeing[t] && !freeing[u] &&
            (line_r[u] == line_r[t]) && !line_bad(line_r[t])) begin
          h_order_ok = h_order_ok && (older_r[t][u] || older_r[u][t]);
        end
        for (int unsigned w = 0; w < TRACKERS; w++) begin
          if (older_r[t][u] && older_r[u][w] && live_r[w]) begin
            h_order_ok = h_order_ok && older_r[t][w];
          end
        end
      end
      // Chains: a linked tracker waits exactly while an older one is live,
      // on the youngest of them
      if (dut_valid[t] && line_bad(line_r[t])) begin
        h_chain_ok = h_chain_ok && (older_r[t] == '0);
      end
      if (dut_valid[t] && !line_bad(line_r[t])) begin
        h_chain_ok = h_chain_ok && (dut_blocked[t] == (older_live[t] != '0));
        if (dut_blocked[t]) begin
          h_chain_ok = h_chain_ok && (u_tt.ctl_r[t].pred < trk_t'(TRACKERS)) &&
              older_live[t][u_tt.ctl_r[t].pred[ID_W-1:0]] &&
              ((older_live[t] & ~older_r[u_tt.ctl_r[t].pred[ID_W-1:0]]) ==
               (tvec_t'(1) << u_tt.ctl_r[t].pred[ID_W-1:0]));
        end
        // The tail is the youngest linked tracker of its line
        for (int unsigned v = 0; v < TRACKERS; v++) begin
          if (dut_valid[v] && older_r[v][t]) begin
            h_tail_ok = h_tail_ok && !dut_tail[t];
          end
        end
        if (!dut_tail[t]) begin
          logic younger;
          younger = 1'b0;
          for (int unsigned v = 0; v < TRACKERS; v++) begin
            younger = younger || (dut_valid[v] && older_r[v][t]);
          end
          h_tail_ok = h_tail_ok && younger;
        end
      end
      // A tracker at the head of its line that has had no pass served asks
      // for one, or its pass is on the way
      if (dut_valid[t] && !dut_blocked[t] && !active_r[t]) begin
        h_new_ok = h_new_ok && (u_tt.ctl_r[t].preq || hold || dut_flight[t]);
      end
      // A waiting tracker has not started
      if (dut_valid[t] && dut_blocked[t]) begin
        h_new_ok = h_new_ok && !u_tt.ctl_r[t].relook && !u_tt.ctl_r[t].rphase &&
            !u_tt.ctl_r[t].recover && !u_tt.ctl_r[t].parked && !active_r[t] &&
            !u_tt.ctl_r[t].need.comp_ack && !u_tt.ctl_r[t].need.replies &&
            !u_tt.ctl_r[t].need.data && !u_tt.ctl_r[t].need.mem_wr && !u_tt.ctl_r[t].need.alu &&
            !u_tt.ctl_r[t].need.operand && !u_tt.ctl_r[t].need.stash &&
            !u_tt.ctl_r[t].fwd_need && !u_tt.ctl_r[t].rsp_need;
      end
      // Replies outstanding: no pass requested, held or in flight
      if (dut_valid[t] && u_tt.ctl_r[t].rphase) begin
        h_new_ok = h_new_ok && !u_tt.ctl_r[t].preq && !hold && !dut_flight[t] &&
            !u_tt.ctl_r[t].parked && !u_tt.ctl_r[t].relook;
      end
      // A look-up after recovery waits for nothing else
      if (dut_valid[t] && u_tt.ctl_r[t].relook) begin
        h_new_ok = h_new_ok && !u_tt.ctl_r[t].preq && !hold && !dut_flight[t] &&
            !u_tt.ctl_r[t].parked && !u_tt.ctl_r[t].rphase;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stashing and the memory write. The model follows the final pass that
  // sets need.stash, the reply from the target named by the allocation's
  // hint or a cancel from the data buffer, the RESOLVE that a drop owes,
  // and the memory write need and its hand-off. A look-up after a recovery
  // forgets the memory write, as the unit does.
  // ---------------------------------------------------------------------
  logic [TRACKERS-1:0][STASH_TGT_W-1:0] target_r;
  tvec_t stash_had_r;  // the final pass set need.stash
  tvec_t stash_wait_r;  // reply or cancel awaited
  tvec_t stash_owed_r;  // RESOLVE after a drop not yet through D3
  tvec_t stash_lost_r;  // the stash was dropped or cancelled
  tvec_t mem_need_r;  // a decision set need.mem_wr
  tvec_t mem_done_r;  // the memory write was handed over
  tvec_t stash_accept;
  logic rsp_stash;
  logic act_final;
  logic kept_r;  // a reply accepted last cycle, for the counters
  logic dropped_r;

  assign rsp_stash = (i_rsp_in.op == RSP_STASH_KEPT) || (i_rsp_in.op == RSP_STASH_DROPPED);
  assign act_final = i_act.valid && !i_act.park && !i_act.replay;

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
      stash_lost_r <= '0;
      mem_need_r   <= '0;
      mem_done_r   <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (alloc_new && (alloc_id == id_t'(t))) begin
          stash_had_r[t]  <= 1'b0;
          stash_wait_r[t] <= 1'b0;
          stash_owed_r[t] <= 1'b0;
          stash_lost_r[t] <= 1'b0;
          mem_need_r[t]   <= 1'b0;
          mem_done_r[t]   <= 1'b0;
        end else begin
          if (act_final && (act_id == id_t'(t))) begin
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
              stash_lost_r[t] <= 1'b1;
            end
          end
          if (u_tt.relook_pick[t]) begin
            mem_need_r[t] <= 1'b0;
            mem_done_r[t] <= 1'b0;
          end else begin
            if (act_final && (act_id == id_t'(t)) && i_act.need.mem_wr) begin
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

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      target_r[alloc_id] <= alloc_r.hint.target;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_r <= 1'b0;
      dropped_r <= 1'b0;
    end else begin
      kept_r <= (stash_accept != '0) && (i_rsp_in.op == RSP_STASH_KEPT);
      dropped_r <= (stash_accept != '0) && (i_rsp_in.op == RSP_STASH_DROPPED);
    end
  end

  // The unit's stash and memory write state as the model sees it. After
  // its final pass a stashing tracker has no pass but the RESOLVE a drop
  // owes, which carries the drop as its reply.
  logic h_stash_ok;

  always_comb begin
    h_stash_ok = 1'b1;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      logic hold;
      logic any_pass;
      hold = u_tt.u_pass.cand_valid_r && (u_tt.u_pass.cand_r.trk == trk_t'(t)) &&
          !u_tt.u_pass.cand_doomed_r;
      any_pass = u_tt.ctl_r[t].preq || hold || dut_flight[t] || u_tt.ctl_r[t].parked;
      if (!dut_valid[t]) begin
        h_stash_ok = h_stash_ok && !u_tt.ctl_r[t].need.stash && !u_tt.ctl_r[t].stash_reply &&
            !u_tt.ctl_r[t].stash_drop && !stash_wait_r[t] && !stash_owed_r[t];
      end else begin
        h_stash_ok = h_stash_ok && (u_tt.u_alloc.info_r[t].hint.target == target_r[t]) &&
            (u_tt.ctl_r[t].need.stash == stash_had_r[t]) &&
            ((u_tt.ctl_r[t].need.stash && !u_tt.ctl_r[t].stash_reply) == stash_wait_r[t]) &&
            (u_tt.ctl_r[t].stash_drop == stash_owed_r[t]) &&
            (!u_tt.ctl_r[t].stash_drop || u_tt.ctl_r[t].stash_reply) &&
            (!u_tt.ctl_r[t].stash_reply || u_tt.ctl_r[t].need.stash) &&
            (!stash_owed_r[t] || stash_lost_r[t]) && (!stash_lost_r[t] || stash_had_r[t]) &&
            (u_tt.ctl_r[t].need.mem_wr == mem_need_r[t]) && (u_tt.ctl_r[t].wr == mem_done_r[t]) &&
            (!u_tt.ctl_r[t].recover || u_tt.ctl_r[t].rphase);
        if ((op_r[t] == OP_IO_WR_FULL) || (op_r[t] == OP_IO_WR_PART)) begin
          h_stash_ok = h_stash_ok && !u_tt.ctl_r[t].need.alu && !u_tt.ctl_r[t].need.operand;
        end else begin
          h_stash_ok = h_stash_ok && !stash_had_r[t];
        end
        if (stash_had_r[t]) begin
          h_stash_ok = h_stash_ok && !dut_blocked[t] && !u_tt.ctl_r[t].rphase &&
              !u_tt.ctl_r[t].relook && !u_tt.ctl_r[t].recover && active_r[t] &&
              (any_pass == stash_owed_r[t]);
        end
        if (stash_owed_r[t]) begin
          h_stash_ok = h_stash_ok && (u_tt.ctl_r[t].pkind == PASS_RESOLVE) &&
              (u_tt.ctl_r[t].reply == RSP_STASH_DROPPED) &&
              (!flight_r[t] || (kind_r[t] == PASS_RESOLVE));
        end
      end
    end
    if (i_rst_n) begin
      h_stash : assert (h_stash_ok);
    end
  end

  logic h_amo_ok;

  always_comb begin
    h_amo_ok = 1'b1;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (dut_valid[t]) begin
        h_amo_ok = h_amo_ok && (!u_tt.ctl_r[t].alu || amo_started_r[t]) &&
            (!amo_started_r[t] || u_tt.ctl_r[t].amo_sent) && (!u_tt.ctl_r[t].io || io_ended_r[t]) &&
            (!io_ended_r[t] || u_tt.ctl_r[t].io_sent);
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_live : assert (h_live_ok);
      h_info : assert (h_info_ok);
      h_free_list : assert (h_free_list_ok);
      h_flight : assert (h_flight_ok);
      h_cand : assert (h_cand_ok);
      h_one_pass : assert (h_one_pass_ok);
      h_order : assert (h_order_ok);
      h_chain : assert (h_chain_ok);
      h_tail : assert (h_tail_ok);
      h_new : assert (h_new_ok);
      // Chain links name a tracker of the build, and the new-tracker mask
      // matches the new tracker
      h_shape : assert (h_shape_ok);
      // The registered completion grant and readiness are still current,
      // and the grant register holds one grant and its index
      h_ready :
      assert (((u_tt.u_done.comp_grant_r & ~u_tt.u_done.comp_ready) == '0) &&
              ((u_tt.u_done.comp_grant_r & (u_tt.u_done.comp_grant_r - 1'b1)) == '0) &&
              (u_tt.u_done.comp_fire_r == (u_tt.u_done.comp_grant_r != '0)) &&
              (!u_tt.u_done.comp_fire_r ||
               u_tt.u_done.comp_grant_r[u_tt.u_done.comp_index_r]) &&
              ((u_tt.u_done.amo_ready_r & ~u_tt.u_done.amo_ready) == '0) &&
              ((u_tt.u_done.io_ready_r & ~u_tt.u_done.io_ready) == '0));
      // An atomic executes only after it started, a slot is released only
      // after its I/O operation ended
      h_amo : assert (h_amo_ok);
      h_free_pool :
      assert (!free_valid || ((free_pool == pool_r[free_id]) &&
                                            (free_amo == (op_r[free_id] == OP_ATOMIC))));
    end
  end

  // ---------------------------------------------------------------------
  // Environment rules
  // ---------------------------------------------------------------------
  always_comb begin
    if (i_rst_n) begin
      assume (!i_pick || (alloc_avail && (settle_r == 2'd3)));
      assume (i_alloc.addr[LINE_W-1:1] == '0);
      assume (i_alloc.op <= OP_RECOVER);
      assume (i_alloc.pool <= POOL_RAS);
      // A decision only for a pass in flight, at most once. RESOLVE and
      // RECOVER passes write their entry from the pass alone and wait for
      // no further replies.
      assume (!i_act.valid || ((i_act.trk < trk_t'(TRACKERS)) && flight_r[act_id]));
      assume (!i_act.valid || (kind_r[act_id] == PASS_LOOKUP) ||
              (!i_act.need.replies && !i_act.recover));
      // The atomic unit executes only what the trackers started
      assume ((i_evt_alu & ~amo_started_r) == '0);
      // The I/O port releases only a slot whose operation has ended
      assume ((i_evt_io & ~io_ended_r) == '0);
      // Parks name one of the three wake-ups
      assume (!i_act.valid || !i_act.park || (i_act.park_on <= PARK_VCRD));
      // A stashing write's final pass is a LOOKUP or RESOLVE that waits for
      // no replies, once per tracker, and the RESOLVE after a drop asks for
      // nothing. An I/O write never waits for an atomic.
      assume (!act_final || !i_act.need.stash ||
              (!i_act.need.replies && !i_act.recover && (kind_r[act_id] != PASS_RECOVER) &&
               !stash_had_r[act_id] &&
               ((op_r[act_id] == OP_IO_WR_FULL) || (op_r[act_id] == OP_IO_WR_PART))));
      assume (!i_act.valid ||
              !((op_r[act_id] == OP_IO_WR_FULL) || (op_r[act_id] == OP_IO_WR_PART)) ||
              (!i_act.need.alu && !i_act.need.operand));
      assume (!act_final || !stash_owed_r[act_id] ||
              ((i_act.need == '0) && !i_act.fwd_valid && !i_act.rsp_valid && !i_act.recover));
      // The data buffer cancels only a DATA_STASH whose reply is awaited,
      // and never beside that reply
      assume ((i_evt_stash_cancel & ~stash_wait_r) == '0);
      assume ((i_evt_stash_cancel & stash_accept) == '0);
      // The top marks beat 1 only on a tracker that takes the beat
      assume ((i_evt_dat_in & ~i_evt_dat_beat) == '0);
    end
  end

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
  logic serve_older;
  logic serve_peer;

  always_comb begin
    serve_older = 1'b0;
    serve_peer  = 1'b0;
    for (int unsigned u = 0; u < TRACKERS; u++) begin
      if (served && (id_t'(u) != take_trk_r) && live_r[u] && !freeing[u] &&
          !line_bad(line_r[take_trk_r])) begin
        serve_older = serve_older || older_r[take_trk_r][u];
        serve_peer  = serve_peer || (active_r[u] && (line_r[u] == line_r[take_trk_r]));
      end
    end
  end

  // Allocation of a free tracker, completion of a live one, once each. A
  // tracker is free from the cycle before its completion is reported.
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_alloc_valid || ((alloc_tracker_r < trk_t'(TRACKERS)) &&
                         (!live_r[alloc_id] || freeing[alloc_id])));
  a_head_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !alloc_avail || ((alloc_trk < trk_t'(TRACKERS)) &&
                       (!live_r[alloc_trk[ID_W-1:0]] || freeing[alloc_trk[ID_W-1:0]]) &&
                       !in_register[alloc_trk[ID_W-1:0]]));
  a_free_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !free_valid || ((free_trk < trk_t'(TRACKERS)) && live_r[free_id]));
  a_free_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !free_valid ||
      ((free_pool == pool_r[free_id]) && (free_amo == (op_r[free_id] == OP_ATOMIC))));

  // Nothing from the pipeline can still arrive for a freed tracker
  a_free_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !free_valid || (!flight_r[free_id] && !(served && (take_trk_r == free_id))));

  // Passes carry a live tracker's own request, or the request of the
  // allocation register
  a_pass_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pass_valid || ((pass.trk < trk_t'(TRACKERS)) &&
                      ((live_r[pass_id] && (pass.addr == line_r[pass_id]) &&
                        (pass.op == op_r[pass_id])) ||
                       (in_register[pass_id] && (pass.addr == alloc_r.addr) &&
                        (pass.op == alloc_r.op)))));

  // One tracker of the good line served at a time, in allocation order
  a_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !serve_older);
  a_line_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !serve_peer);

  // Stash replies: the unit takes exactly those the model awaits and
  // reports each once. A tracker is freed only after its stash reply, the
  // RESOLVE after a drop and its memory write hand-off.
  a_stash_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rsp_in_valid && rsp_stash) || (u_tt.rsp_hit == stash_accept));
  a_stash_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stash_kept == kept_r) && (stash_dropped == dropped_r));
  a_free_stash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !free_valid || (!stash_wait_r[free_id] && !stash_owed_r[free_id]));
  a_free_mem_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !free_valid || !mem_need_r[free_id] || mem_done_r[free_id]);

  // Scenarios the bound reaches
  c_stash_kept_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      free_valid && stash_had_r[free_id] && !stash_lost_r[free_id]);
  c_stash_dropped_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      free_valid && stash_lost_r[free_id] && mem_need_r[free_id]);
  c_stash_io_early :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      io_done_valid && stash_wait_r[io_done_trk[ID_W-1:0]]);
  c_stash_cancel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_stash_cancel != '0);
  c_chain_served :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) served && chained_r[take_trk_r]);
  c_kill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pass_kill);
  c_bad_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && line_bad(alloc_r.addr) && ((dut_bad & dut_valid) != '0));
  c_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick && free_seen_r && (alloc_trk[ID_W-1:0] == free_seen_id_r));

  // A tracker at the head of its line is offered within the bound
  for (genvar t = 0; t < TRACKERS; t++) begin : g_offer
    a_head_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[t] <= WAIT_W'(OFFER_BOUND));
  end

  // ---------------------------------------------------------------------
  // Beats of a data reply. An agent may send beat 1 ahead of beat 0. The
  // model notes each WB_DATA beat that a live tracker takes, by beat, from
  // its allocation or its look-up after a recovery. A tracker whose reply
  // carried data completes, looks up again or releases its I/O operation
  // only once both beats are in.
  // ---------------------------------------------------------------------
  logic  [TRACKERS-1:0][BEATS-1:0] beats_r;
  tvec_t                           overtook_r;  // beat 1 came while beat 0 was owed
  logic                            h_beats_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_r    <= '0;
      overtook_r <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if ((alloc_new && (alloc_id == id_t'(t))) || u_tt.relook_pick[t]) begin
          beats_r[t]    <= '0;
          overtook_r[t] <= 1'b0;
        end else if (dut_valid[t] && i_evt_dat_beat[t]) begin
          beats_r[t][i_evt_dat_in[t]] <= 1'b1;
          if (i_evt_dat_in[t] && !beats_r[t][0]) begin
            overtook_r[t] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    h_beats_ok = 1'b1;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (dut_valid[t]) begin
        h_beats_ok = h_beats_ok && (u_tt.ctl_r[t].dat_beats == beats_r[t]) &&
            (!overtook_r[t] || beats_r[t][1]);
      end
    end
    if (i_rst_n) begin
      h_beats : assert (h_beats_ok);
    end
  end

  a_free_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !free_valid || !u_tt.ctl_r[free_id].rdata || (beats_r[free_id] == '1));

  for (genvar t = 0; t < TRACKERS; t++) begin : g_beats
    a_relook_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !u_tt.relook_pick[t] || !u_tt.ctl_r[t].rdata || (beats_r[t] == '1));
    a_io_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !u_tt.io_grant[t] || !u_tt.ctl_r[t].rdata || (beats_r[t] == '1));
  end

  // A data reply met with both beats in after beat 1 came first. The free
  // that follows lies beyond the cover depth, and tt_done bounds the
  // completion of a tracker whose needs are met.
  tvec_t overtook_met;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      overtook_met[t] = dut_valid[t] && u_tt.ctl_r[t].rdata && overtook_r[t] &&
          (beats_r[t] == '1) && u_tt.u_done.met[t];
    end
  end

  c_overtook_met :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) overtook_met != '0);

  // ---------------------------------------------------------------------
  // Progress once the replies are in. The pipeline side is free, so each
  // step is bounded on its own: the last reply turns into a pass request
  // in the next cycle, a pass request reaches D0 within OFFER_BOUND cycles
  // in which D0 is ready, and a tracker whose needs are all met frees
  // within COMP_BOUND cycles.
  // ---------------------------------------------------------------------
  localparam int unsigned COMP_BOUND = TRACKERS;

  tvec_t replies_in;
  tvec_t replies_in_r;
  tvec_t pass_wait;
  tvec_t comp_wait;
  logic [TRACKERS-1:0][WAIT_W-1:0] pass_wait_r;
  logic [TRACKERS-1:0][WAIT_W-1:0] comp_wait_r;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      // The last expected reply arrives
      replies_in[t] = dut_valid[t] && u_tt.ctl_r[t].rphase && u_tt.rsp_hit[t] &&
          (i_rsp_in.op != RSP_COMP_ACK) &&
          ((u_tt.ctl_r[t].pending & ~(agent_vec_t'(1) << i_rsp_in.src)) == '0);
      pass_wait[t] = dut_valid[t] && u_tt.ctl_r[t].preq && !dut_blocked[t] &&
          !(pass_valid && (pass_id == id_t'(t)));
      comp_wait[t] = u_tt.u_done.comp_ready[t] && !u_tt.u_done.o_comp_grant[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replies_in_r <= '0;
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        pass_wait_r[t] <= '0;
        comp_wait_r[t] <= '0;
      end
    end else begin
      replies_in_r <= replies_in;
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (!pass_wait[t]) begin
          pass_wait_r[t] <= '0;
        end else if (i_pass_ready && (pass_wait_r[t] != '1)) begin
          pass_wait_r[t] <= pass_wait_r[t] + 1'b1;
        end
        if (!comp_wait[t]) begin
          comp_wait_r[t] <= '0;
        end else if (comp_wait_r[t] != '1) begin
          comp_wait_r[t] <= comp_wait_r[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : g_progress
    a_resolve_asked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !replies_in_r[t] || (u_tt.ctl_r[t].preq && !u_tt.ctl_r[t].rphase &&
                             (u_tt.ctl_r[t].pkind != PASS_LOOKUP)));
    a_done_pass_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_wait_r[t] <= WAIT_W'(OFFER_BOUND));
    a_done_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) comp_wait_r[t] <= WAIT_W'(COMP_BOUND));
  end

  // ---------------------------------------------------------------------
  // Parked passes. The model parks a tracker on a decision with park set
  // and no wake-up in the same cycle, and wakes it on the first install,
  // way release or victim credit that matches. A parked tracker has no
  // pass anywhere, and a woken one asks for exactly one replay.
  // ---------------------------------------------------------------------
  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;

  typedef logic [SET_W-1:0] park_set_t;

  tvec_t                    parked_r;
  park_e     [TRACKERS-1:0] park_on_r;
  park_set_t [TRACKERS-1:0] park_set_r;
  way_t      [TRACKERS-1:0] park_way_r;
  tvec_t                    woken;
  tvec_t                    woken_r;
  logic                     act_wake;
  tvec_t                    ahead_r;  // line read ahead, held or outstanding
  tvec_t                    ahead_in_r;  // and its full event has come

  function automatic logic wakes(park_e on, park_set_t set, way_t way);
    unique case (on)
      PARK_FILL:
      return i_install_valid && (set == i_install_set[SET_W-1:0]) && (way == i_install_way);
      PARK_WAY: return i_way_free_valid && (set == i_way_free_set[SET_W-1:0]);
      PARK_VCRD: return i_vcrd_free;
      default: return 1'b0;
    endcase
  endfunction

  assign act_wake = wakes(i_act.park_on, i_act.park_set[SET_W-1:0], i_act.park_way);

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      woken[t] = (parked_r[t] && wakes(park_on_r[t], park_set_r[t], park_way_r[t])) ||
          (i_act.valid && (act_id == id_t'(t)) && !i_act.replay && i_act.park && act_wake);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r <= '0;
      woken_r  <= '0;
    end else begin
      woken_r <= woken;
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (i_act.valid && (act_id == id_t'(t)) && !i_act.replay && i_act.park) begin
          parked_r[t] <= !act_wake;
        end else if (woken[t]) begin
          parked_r[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (i_act.valid && (act_id == id_t'(t)) && !i_act.replay && i_act.park) begin
        park_on_r[t]  <= i_act.park_on;
        park_set_r[t] <= i_act.park_set[SET_W-1:0];
        park_way_r[t] <= i_act.park_way;
      end
    end
  end

  // Unit and model agree on the parked trackers and what each waits for
  logic h_park_ok;

  always_comb begin
    h_park_ok = 1'b1;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      h_park_ok = h_park_ok && (u_tt.ctl_r[t].parked == parked_r[t]) && (!parked_r[t] ||
          ((u_tt.ctl_r[t].park_on == park_on_r[t]) && (u_tt.ctl_r[t].park_set == set_t'(park_set_r[t])) &&
           (u_tt.ctl_r[t].park_way == park_way_r[t]) && live_r[t] && !freeing[t]));
    end
    if (i_rst_n) begin
      h_park : assert (h_park_ok);
    end
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : g_park
    // Nothing of a parked tracker is offered, in flight or let through D1
    a_park_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !parked_r[t] || (!(pass_valid && (pass_id == id_t'(t))) && !flight_r[t] &&
                         !(served && (take_trk_r == id_t'(t))) && !u_tt.ctl_r[t].preq));
    // A wake-up is never missed: the tracker asks for its replay, or after
    // a read ahead waits for the line and asks once it is in
    a_park_replay :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !woken_r[t] || (!u_tt.ctl_r[t].parked &&
                        (u_tt.ctl_r[t].preq || (ahead_r[t] && !ahead_in_r[t]))));
  end

  // ---------------------------------------------------------------------
  // Read ahead. The model follows the park that reads the line, the slot's
  // full event after it and the served decision that uses or drops it. No
  // pass of the tracker is asked for, offered or in flight before the line
  // is in, the replay follows its full event, and the tracker never
  // completes with the read outstanding.
  // ---------------------------------------------------------------------
  tvec_t ahead_woken_r;  // woken while the line was outstanding
  tvec_t ahead_go_r;  // the line came in for a woken tracker
  logic  act_ahead;
  logic  act_read_op;

  assign act_ahead = i_act.valid && !i_act.replay && i_act.park && i_act.mem_rd;
  assign act_read_op = (op_r[act_id] == OP_GETS) || (op_r[act_id] == OP_GET_INSTR) ||
      (op_r[act_id] == OP_GETX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r       <= '0;
      ahead_in_r    <= '0;
      ahead_woken_r <= '0;
      ahead_go_r    <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        ahead_go_r[t] <= (ahead_woken_r[t] || woken[t]) && ahead_r[t] && !ahead_in_r[t] &&
            i_evt_full[t];
        if (alloc_new && (alloc_id == id_t'(t))) begin
          ahead_r[t]       <= 1'b0;
          ahead_in_r[t]    <= 1'b0;
          ahead_woken_r[t] <= 1'b0;
        end else if (act_ahead && (act_id == id_t'(t))) begin
          ahead_r[t]       <= 1'b1;
          ahead_in_r[t]    <= 1'b0;
          ahead_woken_r[t] <= act_wake;
        end else if (act_final && (act_id == id_t'(t))) begin
          ahead_r[t]       <= 1'b0;
          ahead_in_r[t]    <= 1'b0;
          ahead_woken_r[t] <= 1'b0;
        end else if (ahead_r[t]) begin
          if (i_evt_full[t]) begin
            ahead_in_r[t] <= 1'b1;
          end
          if (i_evt_full[t] || ahead_in_r[t]) begin
            ahead_woken_r[t] <= 1'b0;
          end else if (woken[t]) begin
            ahead_woken_r[t] <= 1'b1;
          end
        end
      end
    end
  end

  // D3 reads a line ahead only for a LOOKUP of a read parked on a fill of
  // a tracker with none, into its empty slot, and drops only a line held,
  // with nothing else to send or read. The data buffer gives no full event
  // while the read is asked for or the line is dropped, nor a second one.
  always_comb begin
    if (i_rst_n) begin
      assume (!i_act.valid || !i_act.mem_rd || !ahead_r[act_id]);
      assume (!act_ahead || ((kind_r[act_id] == PASS_LOOKUP) && act_read_op &&
                             (i_act.park_on == PARK_FILL) && !u_tt.ctl_r[act_id].full &&
                             !i_evt_full[act_id]));
      assume (!i_act.valid || !i_act.ahead_drop ||
              (act_final && ahead_r[act_id] && !i_act.send_valid && !i_act.mem_rd &&
               !i_evt_full[act_id]));
      assume ((i_evt_full & ahead_r & ahead_in_r) == '0);
    end
  end

  // Unit and model agree on the read-ahead state
  logic h_ahead_ok;

  always_comb begin
    h_ahead_ok = 1'b1;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      logic hold;
      hold = u_tt.u_pass.cand_valid_r && (u_tt.u_pass.cand_r.trk == trk_t'(t)) &&
          !u_tt.u_pass.cand_doomed_r;
      h_ahead_ok = h_ahead_ok && (u_tt.ctl_r[t].ahead == ahead_r[t]) &&
          (u_tt.ctl_r[t].ahead_wait == ahead_woken_r[t]) && (!ahead_in_r[t] || ahead_r[t]) &&
          (!ahead_woken_r[t] || (ahead_r[t] && !ahead_in_r[t] && !parked_r[t]));
      if (ahead_r[t]) begin
        h_ahead_ok = h_ahead_ok && live_r[t] && (u_tt.ctl_r[t].full == ahead_in_r[t]) &&
            (u_tt.ctl_r[t].pkind == PASS_LOOKUP) && !u_tt.ctl_r[t].rphase &&
            !u_tt.ctl_r[t].relook && !dut_blocked[t] &&
            ((op_r[t] == OP_GETS) || (op_r[t] == OP_GET_INSTR) || (op_r[t] == OP_GETX));
        h_ahead_ok = h_ahead_ok && (parked_r[t] || ahead_woken_r[t] || u_tt.ctl_r[t].preq ||
                                    hold || dut_flight[t]);
        if (!ahead_in_r[t]) begin
          h_ahead_ok = h_ahead_ok && !u_tt.ctl_r[t].preq && !hold && !dut_flight[t] &&
              !flight_r[t] && !(u_tt.u_pass.pick_valid_r && u_tt.u_pass.pick_r[t]) &&
              (parked_r[t] || ahead_woken_r[t]);
        end
      end
      if (!live_r[t]) begin
        h_ahead_ok = h_ahead_ok && !ahead_r[t];
      end
    end
    if (i_rst_n) begin
      h_ahead : assert (h_ahead_ok);
    end
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : g_ahead
    a_ahead_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(ahead_r[t] && !ahead_in_r[t]) ||
        (!(pass_valid && (pass_id == id_t'(t))) && !(served && (take_trk_r == id_t'(t))) &&
         !u_tt.ctl_r[t].preq && !u_tt.comp_grant[t]));
    a_ahead_replay :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !ahead_go_r[t] || u_tt.ctl_r[t].preq);
  end

  c_ahead_waited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ahead_go_r != '0);
  c_ahead_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_act.valid && i_act.ahead_drop);

  // A woken tracker's replay is let through D1
  tvec_t replay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_r <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (woken[t]) begin
          replay_r[t] <= 1'b1;
        end else if ((served && (take_trk_r == id_t'(t))) || freeing[t]) begin
          replay_r[t] <= 1'b0;
        end
      end
    end
  end

  c_park_replay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) served && replay_r[take_trk_r]);

  // A WB_DATA beat dropped beside a clean reply was for the reply's
  // tracker and from the reply's agent, from which that tracker takes no
  // data in the cycle of the drop
  logic [TRACKERS-1:0] beat_r;
  id_t                 rsp_id_r;
  agent_t              rsp_src_r;
  agent_t              beat_src_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else begin
      beat_r <= i_evt_dat_beat;
    end
    rsp_id_r   <= i_rsp_in.trk[ID_W-1:0];
    rsp_src_r  <= i_rsp_in.src;
    beat_src_r <= i_dat_beat_src;
  end

  a_beat_drop_unwaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !beat_drop || (beat_r[rsp_id_r] && (beat_src_r == rsp_src_r) &&
                     ((i_dat_beat_src != beat_src_r) || !dat_expect[rsp_id_r])));
  c_beat_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) beat_drop);

  // Every step of the progress is reached
  c_done_resolve :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) replies_in_r != '0);

endmodule
