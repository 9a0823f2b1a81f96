// Pass scheduling. Trackers that want a pass are arbitrated round robin into
// a registered pick, which is loaded into one registered candidate for D0,
// and the arbiter skips trackers whose set will still be in D1 to D3 when
// their pass gets there. A new tracker's first lookup goes to D0 straight
// from the allocation register while the candidate is empty, or into the
// candidate or the pick when its set is free, and otherwise asks the
// arbiter. Its compare and address check come in the same cycle, so a
// chained tracker's pass is killed and a bad address flagged a cycle after
// the take.
module pvh_tt_pass
  import pvh_pkg::*;
  import pvh_tt_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SETS     = FULL_SETS
) (
    input logic i_clk,
    input logic i_rst_n,

    input trk_ctl_t   [TRACKERS-1:0] i_ctl,
    input line_addr_t [TRACKERS-1:0] i_line,
    input trk_info_t  [TRACKERS-1:0] i_info,
    input logic       [TRACKERS-1:0] i_bad_v,

    // Allocation register and its compare
    input logic     i_alloc_valid,
    input trk_req_t i_alloc,
    input trk_t     i_alloc_tracker,
    input logic     i_new_bad,
    input logic     i_link,

    // Offer to D0. The kill and the bad address flag apply to the pass
    // taken one cycle earlier.
    output logic  o_pass_valid,
    input  logic  i_pass_ready,
    output pass_t o_pass,
    output logic  o_pass_kill,
    output logic  o_pass_bad,

    output logic [TRACKERS-1:0] o_grant,
    output logic                o_bypass,
    output logic [TRACKERS-1:0] o_flight_set,
    output logic [TRACKERS-1:0] o_cand_hold
);

  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  // Set bits of a line address, the low bits of its block index
  localparam int unsigned SET_LSB = HASH_W + ENT_IDX_W;
  // A set taken into D0 is busy for the next three cycles. A pick reaches D0
  // two cycles after it is arbitrated, and a new lookup put into the
  // candidate one cycle after, so these many past takes still matter.
  localparam int unsigned PICK_TOOK = 1;
  localparam int unsigned NEW_TOOK = 2;
  // Cycles the arbiter's head may wait for its set before new lookups queue
  // behind it
  localparam int unsigned HEAD_WAIT = 4;
  localparam int unsigned HEAD_WAIT_W = $clog2(HEAD_WAIT + 1);
  // Tracker pairs of the same-set table
  localparam int unsigned PAIRS = TRACKERS * (TRACKERS - 1) / 2;

  typedef logic [SET_W-1:0] pset_t;
  typedef logic [TRACKERS-1:0] tvec_t;

  // Offer and candidate
  logic cand_valid_r;
  pass_t cand_r;
  logic cand_doomed_r;
  logic cand_bad_r;
  pset_t cand_set;
  logic take;
  logic take_doomed;
  logic take_bad;
  logic cand_free;
  logic kill_r;
  logic bad_r;

  // New lookup
  pass_t new_pass;
  pset_t new_set;
  logic new_go;
  logic direct;
  logic new_busy;
  logic new_first;
  logic new_load;
  logic new_park;
  tvec_t new_onehot;
  tvec_t new_mate;
  pset_t pick_set;
  logic new_with_pick;

  // Same-set table
  logic [PAIRS-1:0] mate_r;
  logic [PAIRS-1:0] mate_nxt;
  tvec_t [TRACKERS-1:0] mate;
  tvec_t pick_mate;

  // Sets taken
  logic [NEW_TOOK-1:0] took_valid_r;
  pset_t [NEW_TOOK-1:0] took_set_r;

  // Arbiter and pick
  tvec_t arb_req;
  tvec_t set_busy;
  tvec_t arb_ok;
  tvec_t above_r;
  tvec_t head;
  tvec_t arb_grant;
  logic arb_valid;
  logic head_ok;
  tvec_t reach_above;
  tvec_t reach_all;
  tvec_t head_reach;
  logic [HEAD_WAIT_W-1:0] head_wait_r;
  logic [HEAD_WAIT_W-1:0] head_wait_nxt;
  logic held_r;
  logic pick_valid_r;
  tvec_t pick_r;
  logic pick_yield_r;
  logic pick_load;
  logic pick_free;
  pass_t pick_pass;

  assign new_set     = i_alloc.addr[SET_LSB+:SET_W];
  assign cand_set    = cand_r.addr[SET_LSB+:SET_W];

  // ---------------------------------------------------------------------
  // Offer
  // ---------------------------------------------------------------------

  // The offer to D0 is the candidate, or else the new lookup. The new
  // lookup stays out of the way of a pick that has already let one go
  // first and of an arbiter head that has waited long, and only registers
  // decide that, so nothing new reaches the D0 ready.
  assign new_go      = i_alloc_valid && !held_r && (!pick_valid_r || !pick_yield_r);
  assign direct      = !cand_valid_r && new_go;
  assign take        = (cand_valid_r || direct) && i_pass_ready;
  assign take_doomed = cand_valid_r ? cand_doomed_r : i_link;
  assign take_bad    = cand_valid_r ? cand_bad_r : i_new_bad;
  assign cand_free   = !cand_valid_r || take;

  // A new lookup whose set is busy a cycle from now, or that shares the
  // pick's set, asks the arbiter instead of taking the candidate
  always_comb begin
    new_busy = cand_valid_r && (cand_set == new_set);
    for (int unsigned age = 0; age < NEW_TOOK; age++) begin
      new_busy = new_busy || (took_valid_r[age] && (took_set_r[age] == new_set));
    end
  end

  assign new_first = new_go && !new_busy && !new_with_pick;
  assign new_load = cand_free && new_first && !(direct && take);
  assign pick_load = cand_free && pick_valid_r && !new_load;
  assign pick_free = !pick_valid_r || pick_load;
  assign o_bypass = (direct && take) || new_load;
  assign o_grant = pick_load ? pick_r : '0;

  // Otherwise the new lookup may take a free pick when no tracker asks for a
  // pass, if its set is free two cycles from now. Its tracker is written with the
  // request in this cycle, so the pick finds it in the next.
  assign new_park = pick_free && (arb_req == '0) && new_go && !o_bypass && !i_link &&
      !(took_valid_r[0] && (took_set_r[0] == new_set)) && !(cand_valid_r && (cand_set == new_set)) &&
      !new_with_pick;

  always_comb begin
    new_onehot = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      new_onehot[t] = (i_alloc_tracker == trk_t'(t));
    end
  end

  // Sets of the last takes. A killed pass leaves the pipeline in D1 and
  // does not count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      took_valid_r <= '0;
      took_set_r   <= '0;
    end else begin
      took_valid_r[0] <= take && !take_doomed;
      took_set_r[0]   <= cand_valid_r ? cand_set : new_set;
      for (int unsigned age = 1; age < NEW_TOOK; age++) begin
        took_valid_r[age] <= took_valid_r[age-1];
        took_set_r[age]   <= took_set_r[age-1];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Same-set table
  // ---------------------------------------------------------------------

  // A line register changes only when its tracker is allocated, so the
  // table is written then, from the new set against every line. It is read
  // only for trackers allocated since reset, which have a line, and like the
  // lines it has no reset.
  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      new_mate[t] = (i_line[t][SET_LSB+:SET_W] == new_set);
    end
  end

  always_comb begin
    int unsigned pair;
    pair = 0;
    mate_nxt = mate_r;
    for (int unsigned low = 0; low < TRACKERS; low++) begin
      for (int unsigned high = low + 1; high < TRACKERS; high++) begin
        if (i_alloc_valid && new_onehot[low]) begin
          mate_nxt[pair] = new_mate[high];
        end else if (i_alloc_valid && new_onehot[high]) begin
          mate_nxt[pair] = new_mate[low];
        end
        pair++;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mate_r <= mate_nxt;
  end

  // Each tracker's row of the table, its own bit included
  always_comb begin
    int unsigned pair;
    pair = 0;
    mate = '0;
    for (int unsigned low = 0; low < TRACKERS; low++) begin
      mate[low][low] = 1'b1;
      for (int unsigned high = low + 1; high < TRACKERS; high++) begin
        mate[low][high] = mate_r[pair];
        mate[high][low] = mate_r[pair];
        pair++;
      end
    end
  end

  // Trackers of the pick's set. The arbiter reads this rather than a set
  // register of the pick, which would put a 64-way select of the granted
  // tracker's set between one pick and the next. The pick register is zero
  // while the pick is empty.
  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      pick_mate[t] = ((mate[t] & pick_r) != '0);
    end
  end

  // The new lookup is compared with the pick's set, selected from the
  // lines, which keeps the late allocation register off the wide OR
  assign pick_set = pick_pass.addr[SET_LSB+:SET_W];
  assign new_with_pick = pick_valid_r && (pick_set == new_set);

  // ---------------------------------------------------------------------
  // Arbiter
  // ---------------------------------------------------------------------

  // A picked tracker keeps its request until its pass is loaded, so the
  // pick never goes stale, and it stays out of the arbiter meanwhile
  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      pset_t set;
      set = i_line[t][SET_LSB+:SET_W];
      arb_req[t] = i_ctl[t].valid && i_ctl[t].preq && !pick_r[t];
      set_busy[t] = pick_mate[t] || (cand_valid_r && (set == cand_set)) || (new_go && new_mate[t]);
      for (int unsigned age = 0; age < PICK_TOOK; age++) begin
        set_busy[t] = set_busy[t] || (took_valid_r[age] && (set == took_set_r[age]));
      end
    end
  end

  assign arb_ok = arb_req & ~set_busy;

  // Round robin from the pointer. The first request from the pointer is the
  // head, and the pointer stays on a head whose set is busy while trackers
  // of free sets go ahead of it. No later tracker of the head's set can go
  // first, so the head is picked once its set frees.
  assign head = TRACKERS'(round_robin_onehot(PICK_W'(arb_req), PICK_W'(above_r)));
  assign arb_grant = TRACKERS'(round_robin_onehot(PICK_W'(arb_ok), PICK_W'(above_r)));
  assign arb_valid = (arb_ok != '0);
  assign head_ok = ((head & arb_ok) != '0);

  // The head's prefix OR comes from the requests themselves, which keeps
  // the head's one-hot out of the pointer's path
  assign reach_above = TRACKERS'(prefix_or(PICK_W'(arb_req & above_r)));
  assign reach_all = TRACKERS'(prefix_or(PICK_W'(arb_req)));
  assign head_reach = reach_above[TRACKERS-1] ? reach_above : reach_all;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '1;
    end else if (pick_free && (arb_req != '0)) begin
      above_r <= head_ok ? (head_reach << 1) : head_reach;
    end
  end

  // Head's wait. New lookups can keep the head's set busy, so after
  // HEAD_WAIT cycles they ask the arbiter until the head is picked.
  always_comb begin
    if ((arb_req == '0) || (pick_free && head_ok)) begin
      head_wait_nxt = '0;
    end else if (head_wait_r == HEAD_WAIT_W'(HEAD_WAIT)) begin
      head_wait_nxt = head_wait_r;
    end else begin
      head_wait_nxt = head_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wait_r <= '0;
      held_r <= 1'b0;
    end else begin
      head_wait_r <= head_wait_nxt;
      held_r <= (head_wait_nxt == HEAD_WAIT_W'(HEAD_WAIT));
    end
  end

  // The pick is registered to keep the arbiter apart from the wide mux. It
  // lets at most one new lookup into the candidate ahead of it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_r <= '0;
      pick_yield_r <= 1'b0;
    end else if (pick_free) begin
      pick_valid_r <= arb_valid || new_park;
      pick_r <= new_park ? new_onehot : arb_grant;
      pick_yield_r <= 1'b0;
    end else if (new_load) begin
      pick_yield_r <= 1'b1;
    end
  end

  // Picked tracker's pass. A lookup carries no reply.
  always_comb begin
    pick_pass = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      pass_t one;
      one = '{
          kind: i_ctl[t].pkind,
          trk: trk_t'(t),
          op: i_info[t].op,
          src: i_info[t].src,
          txn: i_info[t].txn,
          addr: i_line[t],
          amo: i_info[t].amo,
          dword: i_info[t].dword,
          owner: i_ctl[t].owner,
          reply: i_ctl[t].reply,
          reply_data: i_ctl[t].rdata,
          bad_addr: i_bad_v[t],
          hint: i_info[t].hint,
          ahead: i_ctl[t].ahead
      };
      if (i_ctl[t].pkind == PASS_LOOKUP) begin
        one.owner = '0;
        one.reply = RSP_RETRY;
        one.reply_data = 1'b0;
      end
      if (pick_r[t]) begin
        pick_pass = pick_pass | one;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Candidate
  // ---------------------------------------------------------------------

  // New tracker's lookup. Its bad address flag is left out of the pass and
  // follows the take by a cycle, which keeps the address check off the
  // path into D1.
  assign new_pass = '{
          kind: PASS_LOOKUP,
          trk: i_alloc_tracker,
          op: i_alloc.op,
          src: i_alloc.src,
          txn: i_alloc.txn,
          addr: i_alloc.addr,
          amo: i_alloc.amo,
          dword: i_alloc.dword,
          owner: '0,
          reply: RSP_RETRY,
          reply_data: 1'b0,
          bad_addr: 1'b0,
          hint: i_alloc.hint,
          ahead: 1'b0
      };

  // A new lookup that was not taken keeps its compare result and its bad
  // address flag beside it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_r <= '0;
      cand_doomed_r <= 1'b0;
      cand_bad_r <= 1'b0;
      kill_r <= 1'b0;
      bad_r <= 1'b0;
    end else begin
      kill_r <= take && take_doomed;
      bad_r  <= take && take_bad;
      if (cand_free) begin
        cand_valid_r <= new_load || pick_load;
        cand_doomed_r <= new_load && i_link;
        cand_bad_r <= new_load && i_new_bad;
        if (new_load) begin
          cand_r <= new_pass;
        end else if (pick_load) begin
          cand_r <= pick_pass;
        end
      end
    end
  end

  assign o_pass = cand_valid_r ? cand_r : new_pass;
  assign o_pass_valid = cand_valid_r || direct;
  assign o_pass_kill = kill_r;
  assign o_pass_bad = bad_r;

  always_comb begin
    o_flight_set = '0;
    o_cand_hold  = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (o_pass.trk == trk_t'(t)) begin
        o_flight_set[t] = take && !take_doomed;
      end
      if (cand_r.trk == trk_t'(t)) begin
        o_cand_hold[t] = cand_valid_r && !cand_doomed_r;
      end
    end
  end

  logic unused_alloc;
  assign unused_alloc = ^{i_alloc.qos, i_alloc.pool};

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  tvec_t arb_live;
  tvec_t tracker_valid;
  tvec_t seen_r;
  tvec_t pick_mate_check;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      arb_live[t] = i_ctl[t].valid && i_ctl[t].preq && !i_ctl[t].blocked;
      tracker_valid[t] = i_ctl[t].valid;
    end
  end

  // Trackers allocated since reset, whose table bits must match their lines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
    end else if (i_alloc_valid) begin
      seen_r <= seen_r | new_onehot;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      pick_mate_check[t] = (i_line[t][SET_LSB+:SET_W] == pick_set);
    end
  end

  // The candidate is held until D0 takes it. A new lookup offered straight
  // from the allocation register is offered for that cycle only.
  a_pass_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_valid_r && !i_pass_ready |=> cand_valid_r && $stable(
      cand_r
  ));
  a_kill_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass_kill |-> $past(
      o_pass_valid && i_pass_ready
  ));
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid_r |-> $onehot(pick_r));
  a_pick_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pick_valid_r |-> (pick_r == '0));
  a_pick_wants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_r & ~arb_live) == '0);
  a_doomed_is_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_valid_r && (cand_doomed_r || cand_bad_r) |-> (cand_r.kind == PASS_LOOKUP));
  a_bad_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass_bad |-> $past(
      o_pass_valid && i_pass_ready
  ));
  // The pick and the candidate are of different sets, and the pick's row of
  // the table matches the lines of the trackers allocated since reset
  a_pick_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r && cand_valid_r |-> (pick_set != cand_set));
  a_pick_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_r & ~seen_r) == '0);
  a_valid_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tracker_valid & ~seen_r) == '0);
  a_pick_mates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> (((pick_mate ^ pick_mate_check) & seen_r) == '0));
  a_grant_free_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (arb_grant & set_busy) == '0);
  // A pick lets one new lookup go first, and none goes ahead of a head
  // that has waited long
  a_yield_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_yield_r |-> !new_load);
  a_held_no_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> !o_bypass);
`endif

endmodule
