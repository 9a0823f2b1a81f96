// Tracker accounting of the request intake. A pool claims a tracker when it
// is allocated one or when a grant reserves one for a resend, and free_r
// counts the trackers nobody has claimed. The room of a pool is every free
// tracker less the unmet reservations of the other pools. The intake decides
// on flags registered from the counters' next values: room for one and for
// two claims in each pool, so a grant and a pick in one cycle never take
// the same last tracker.
module pvh_req_in_pool
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned POOLS    = 6,
    parameter int unsigned WQ_N     = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Reservations
    input logic [3:0] i_resv_wb,
    input logic [3:0] i_resv_c1,
    input logic [3:0] i_resv_c2,

    // Claims and frees
    input logic             i_alloc_valid,
    input pool_e            i_alloc_pool,
    input logic             i_alloc_granted,
    input logic             i_alloc_amo,
    input logic  [     1:0] i_alloc_cls,
    input logic             i_grant_now,
    // The grant that goes when no write-back does, for the room flags
    input logic             i_grant_ahead,
    input logic  [WQ_N-1:0] i_gsel,
    input logic             i_free_valid,
    input pool_e            i_free_pool,
    input logic             i_free_amo,

    // Room
    output logic [POOLS-1:0] o_can1,
    output logic [POOLS-1:0] o_can_new,
    output logic             o_amo_room1,
    output logic             o_amo_new,
    // Class 1 and 2 short of their reservations
    output logic [      2:1] o_short,
    output logic             o_io_cap_ok,
    output logic             o_ras_cap_ok
);

  localparam int unsigned CNT_W = $clog2(TRACKERS + 1);
  localparam int unsigned ROOM_W = CNT_W + 3;
  localparam int unsigned AMO_W = $clog2(AMO_CAP + 1);
  localparam int unsigned WQ_AMO = WQ_N - 1;

  typedef logic [CNT_W-1:0] cnt_t;
  // Wide enough for the caps at any tracker count
  typedef logic [CNT_W+5:0] cap_t;
  typedef logic signed [ROOM_W-1:0] room_t;

  function automatic room_t shortfall(logic [3:0] resv, cnt_t claim);
    room_t resv_w;
    room_t claim_w;
    resv_w  = room_t'(resv);
    claim_w = room_t'(claim);
    return (resv_w > claim_w) ? resv_w - claim_w : room_t'(0);
  endfunction

  // Counters step by one. Both neighbours are formed from the register
  // alone, so the late claim decision only selects.
  function automatic cnt_t step_cnt(cnt_t count, logic up, logic down);
    cnt_t count_up;
    cnt_t count_down;
    count_up   = count + 1'b1;
    count_down = count - 1'b1;
    if (up && !down) begin
      return count_up;
    end else if (down && !up) begin
      return count_down;
    end
    return count;
  endfunction

  function automatic logic [AMO_W-1:0] step_amo(logic [AMO_W-1:0] count, logic up, logic down);
    logic [AMO_W-1:0] count_up;
    logic [AMO_W-1:0] count_down;
    count_up   = count + 1'b1;
    count_down = count - 1'b1;
    if (up && !down) begin
      return count_up;
    end else if (down && !up) begin
      return count_down;
    end
    return count;
  endfunction

  // Shortfall left after the claims it absorbs
  function automatic logic short_left(logic [3:1] at_least, logic [1:0] taken);
    case (taken)
      2'd0: return at_least[1];
      2'd1: return at_least[2];
      default: return at_least[3];
    endcase
  endfunction

  // Flag at a room taken of -1 to 3, with ge[k] the room at least k
  function automatic logic room_at(logic [4:0] ge, logic [2:0] taken);
    case (taken)
      3'd0: return ge[1];
      3'd1: return ge[2];
      3'd2: return ge[3];
      3'd3: return ge[4];
      default: return ge[0];
    endcase
  endfunction

  cnt_t used_r[POOLS];
  cnt_t pend_r[QOS_CLASSES];
  logic [AMO_W-1:0] pend_amo_r;
  logic [AMO_W-1:0] amo_used_r;
  cnt_t free_r;

  // Room flags, registered from the counters' next values
  logic [POOLS-1:0] room1_r;
  logic [POOLS-1:0] room2_r;
  logic short_c1_r;
  logic short_c2_r;
  logic amo_room1_r;
  logic amo_room2_r;
  logic io_cap_r;
  logic ras_cap_r;

  room_t short_c1;
  room_t short_c2;
  room_t short_wb;
  room_t room_base;
  logic grant_amo;
  logic [WQ_N-1:0] grant_q;
  logic alloc_new_claim;
  cnt_t free_base;
  logic [1:0] free_claims;

  // Room of the registered counters, for the assertions and the proofs
  assign short_c1     = shortfall(i_resv_c1, used_r[POOL_C1] + pend_r[1]);
  assign short_c2     = shortfall(i_resv_c2, used_r[POOL_C2] + pend_r[2]);
  assign short_wb     = shortfall(i_resv_wb, used_r[POOL_WB]);
  assign room_base    = room_t'(free_r) - short_c1 - short_c2 - short_wb;

  assign o_can1       = room1_r;
  assign o_amo_room1  = amo_room1_r;
  assign o_io_cap_ok  = io_cap_r;
  assign o_ras_cap_ok = ras_cap_r;
  assign o_short      = {short_c2_r, short_c1_r};

  // Room left for a new request once this cycle's grant has claimed its
  // tracker. A class 1 or 2 grant takes from its own reservation first,
  // which leaves the other pools' room as it was. Only a pick that no
  // write-back wins reads these flags, so they assume the grant goes.
  always_comb begin
    for (int unsigned p = 0; p < POOLS; p++) begin
      logic dec;
      dec = i_grant_ahead;
      if ((i_gsel[1] && (pool_e'(p) != POOL_C1) && short_c1_r) ||
          (i_gsel[2] && (pool_e'(p) != POOL_C2) && short_c2_r)) begin
        dec = 1'b0;
      end
      o_can_new[p] = dec ? room2_r[p] : room1_r[p];
    end
  end

  assign grant_amo = i_grant_now && i_gsel[WQ_AMO];
  assign o_amo_new = (i_grant_ahead && i_gsel[WQ_AMO]) ? amo_room2_r : amo_room1_r;

  // ---------------------------------------------------------------------
  // Next room. The free of this cycle is known early, so the room after it
  // is worked out in full and compared with 1 to 4. The grant and the new
  // claim of the pick come late and only select among those comparisons.
  // A claim into a pool short of its reservation takes from that
  // reservation, which leaves every other pool's room as it was.
  // ---------------------------------------------------------------------
  cnt_t used_free[POOLS];
  room_t free_short_c1;
  room_t free_short_c2;
  room_t free_short_wb;
  room_t free_room_base;
  room_t free_room[POOLS];
  logic [4:0] free_room_ge[POOLS];
  logic [3:1] short_ge[POOLS];
  logic [AMO_W:0] free_amo_total;
  logic [3:0] amo_below;
  logic [POOLS-1:0] claim_grant;
  logic [POOLS-1:0] claim_alloc;
  logic [POOLS-1:0] grant_absorbed;
  logic [POOLS-1:0] alloc_absorbed;
  logic [POOLS-1:0] alloc_sub;
  logic [2:0] grant_dec[POOLS];
  logic [POOLS-1:0] room1_nxt;
  logic [POOLS-1:0] room2_nxt;

  always_comb begin
    for (int unsigned p = 0; p < POOLS; p++) begin
      used_free[p] = used_r[p] - cnt_t'(i_free_valid && (i_free_pool == pool_e'(p)));
    end
  end

  assign free_base = free_r + cnt_t'(i_free_valid);
  assign free_short_c1 = shortfall(i_resv_c1, used_free[POOL_C1] + pend_r[1]);
  assign free_short_c2 = shortfall(i_resv_c2, used_free[POOL_C2] + pend_r[2]);
  assign free_short_wb = shortfall(i_resv_wb, used_free[POOL_WB]);
  assign free_room_base = room_t'(free_base) - free_short_c1 - free_short_c2 - free_short_wb;

  always_comb begin
    free_room[POOL_C0]  = free_room_base;
    free_room[POOL_C1]  = free_room_base + free_short_c1;
    free_room[POOL_C2]  = free_room_base + free_short_c2;
    free_room[POOL_WB]  = free_room_base + free_short_wb;
    free_room[POOL_IO]  = free_room_base;
    free_room[POOL_RAS] = free_room_base;
    for (int unsigned p = 0; p < POOLS; p++) begin
      for (int unsigned k = 0; k <= 4; k++) begin
        free_room_ge[p][k] = (free_room[p] >= room_t'(k));
      end
      short_ge[p] = '0;
    end
    for (int unsigned k = 1; k <= 3; k++) begin
      short_ge[POOL_C1][k] = (free_short_c1 >= room_t'(k));
      short_ge[POOL_C2][k] = (free_short_c2 >= room_t'(k));
      short_ge[POOL_WB][k] = (free_short_wb >= room_t'(k));
    end
  end

  assign free_amo_total = {1'b0, amo_used_r} + {1'b0, pend_amo_r} -
      (AMO_W + 1)'(i_free_valid && i_free_amo);

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      amo_below[k] = (free_amo_total < (AMO_W + 1)'(AMO_CAP - k));
    end
  end

  // Claims of this cycle by pool. A grant or a new request takes a free
  // tracker. An atomic grant is held apart from the classes, so the granted
  // atomic's allocation claims its class's reservation without taking a
  // free tracker, while other granted resends leave every pool as it was.
  assign alloc_new_claim = i_alloc_valid && !i_alloc_granted;

  always_comb begin
    for (int unsigned p = 0; p < POOLS; p++) begin
      claim_alloc[p] = i_alloc_valid && (!i_alloc_granted || i_alloc_amo) &&
          (i_alloc_pool == pool_e'(p));
      claim_grant[p] = 1'b0;
    end
    claim_grant[POOL_C0] = i_grant_now && (i_gsel[0] || i_gsel[WQ_AMO]);
    claim_grant[POOL_C1] = i_grant_now && i_gsel[1];
    claim_grant[POOL_C2] = i_grant_now && i_gsel[2];
  end

  // A claim that its own pool's shortfall takes leaves every other pool's
  // room as it was. The grant's share is known before the pick, and the
  // pick's claim, which a grant into the same pool would leave with one
  // less of the shortfall, only selects.
  always_comb begin
    for (int unsigned p = 0; p < POOLS; p++) begin
      grant_absorbed[p] = claim_grant[p] && short_ge[p][1];
      alloc_absorbed[p] = claim_grant[p] ? short_ge[p][2] : short_ge[p][1];
    end
    for (int unsigned q = 0; q < POOLS; q++) begin
      grant_dec[q] = 3'(i_grant_now);
      alloc_sub[q] = 1'b0;
      for (int unsigned p = 0; p < POOLS; p++) begin
        if (p != q) begin
          grant_dec[q] = grant_dec[q] - 3'(grant_absorbed[p]);
          alloc_sub[q] = alloc_sub[q] || (claim_alloc[p] && alloc_absorbed[p]);
        end
      end
    end
  end

  // Room taken from each pool, from -1 to 2. A granted atomic that its
  // class's shortfall absorbs gives the other pools one more.
  always_comb begin
    for (int unsigned q = 0; q < POOLS; q++) begin
      logic room1_less;
      logic room1_same;
      logic room1_more;
      logic room2_less;
      logic room2_same;
      logic room2_more;
      room1_less = room_at(free_room_ge[q], grant_dec[q] - 3'd1);
      room1_same = room_at(free_room_ge[q], grant_dec[q]);
      room1_more = room_at(free_room_ge[q], grant_dec[q] + 3'd1);
      room2_less = room_at(free_room_ge[q], grant_dec[q]);
      room2_same = room_at(free_room_ge[q], grant_dec[q] + 3'd1);
      room2_more = room_at(free_room_ge[q], grant_dec[q] + 3'd2);
      case ({alloc_new_claim, alloc_sub[q]})
        2'b10: begin
          room1_nxt[q] = room1_more;
          room2_nxt[q] = room2_more;
        end
        2'b01: begin
          room1_nxt[q] = room1_less;
          room2_nxt[q] = room2_less;
        end
        default: begin
          room1_nxt[q] = room1_same;
          room2_nxt[q] = room2_same;
        end
      endcase
    end
  end

  // Shortfall flags after this cycle's claims
  logic short_c1_nxt;
  logic short_c2_nxt;

  always_comb begin
    logic [1:0] taken_c1;
    logic [1:0] taken_c2;
    taken_c1 = 2'(grant_absorbed[POOL_C1]);
    taken_c2 = 2'(grant_absorbed[POOL_C2]);
    short_c1_nxt = claim_alloc[POOL_C1] ?
        short_left(short_ge[POOL_C1], taken_c1 + 2'(alloc_absorbed[POOL_C1])) :
        short_left(short_ge[POOL_C1], taken_c1);
    short_c2_nxt = claim_alloc[POOL_C2] ?
        short_left(short_ge[POOL_C2], taken_c2 + 2'(alloc_absorbed[POOL_C2])) :
        short_left(short_ge[POOL_C2], taken_c2);
  end

  // Accounting updates
  logic [QOS_CLASSES-1:0] pend_use;
  logic pend_amo_use;

  assign free_claims = {alloc_new_claim, i_grant_now};
  assign grant_q = i_grant_now ? i_gsel : '0;

  always_comb begin
    for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
      pend_use[c] = i_alloc_valid && i_alloc_granted && !i_alloc_amo && (i_alloc_cls == 2'(c));
    end
  end

  assign pend_amo_use = i_alloc_valid && i_alloc_granted && i_alloc_amo;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned p = 0; p < POOLS; p++) begin
        used_r[p] <= '0;
      end
      for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
        pend_r[c] <= '0;
      end
      pend_amo_r <= '0;
      amo_used_r <= '0;
      free_r <= cnt_t'(TRACKERS);
      room1_r <= '0;
      room2_r <= '0;
      short_c1_r <= 1'b0;
      short_c2_r <= 1'b0;
      amo_room1_r <= 1'b0;
      amo_room2_r <= 1'b0;
      io_cap_r <= 1'b0;
      ras_cap_r <= 1'b0;
    end else begin
      for (int unsigned p = 0; p < POOLS; p++) begin
        used_r[p] <= step_cnt(
            used_r[p],
            i_alloc_valid && (i_alloc_pool == pool_e'(p)),
            i_free_valid && (i_free_pool == pool_e'(p))
        );
      end
      for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
        pend_r[c] <= step_cnt(pend_r[c], grant_q[c], pend_use[c]);
      end
      pend_amo_r <= step_amo(pend_amo_r, grant_q[WQ_AMO], pend_amo_use);
      amo_used_r <= step_amo(amo_used_r, i_alloc_valid && i_alloc_amo, i_free_valid && i_free_amo);
      case (free_claims)
        2'b00:   free_r <= free_base;
        2'b11:   free_r <= free_base - cnt_t'(2);
        default: free_r <= free_base - 1'b1;
      endcase
      room1_r <= room1_nxt;
      room2_r <= room2_nxt;
      short_c1_r <= short_c1_nxt;
      short_c2_r <= short_c2_nxt;
      case ({grant_amo, alloc_new_claim && i_alloc_amo})
        2'b00: begin
          amo_room1_r <= amo_below[0];
          amo_room2_r <= amo_below[1];
        end
        2'b11: begin
          amo_room1_r <= amo_below[2];
          amo_room2_r <= amo_below[3];
        end
        default: begin
          amo_room1_r <= amo_below[1];
          amo_room2_r <= amo_below[2];
        end
      endcase
      io_cap_r <= claim_alloc[POOL_IO] ? (cap_t'(used_free[POOL_IO]) < cap_t'(IO_TRK_CAP - 1)) :
          (cap_t'(used_free[POOL_IO]) < cap_t'(IO_TRK_CAP));
      ras_cap_r <= claim_alloc[POOL_RAS] ?
          (cap_t'(used_free[POOL_RAS]) < cap_t'(RAS_TRK_CAP - 1)) :
          (cap_t'(used_free[POOL_RAS]) < cap_t'(RAS_TRK_CAP));
    end
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [CNT_W+3:0] claimed_sum;

  always_comb begin
    claimed_sum = (CNT_W + 4)'(free_r) + (CNT_W + 4)'(pend_amo_r);
    for (int unsigned p = 0; p < POOLS; p++) begin
      claimed_sum = claimed_sum + (CNT_W + 4)'(used_r[p]);
    end
    for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
      claimed_sum = claimed_sum + (CNT_W + 4)'(pend_r[c]);
    end
  end

  a_tracker_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claimed_sum == (CNT_W + 4)'(TRACKERS));
  a_reservations_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
      i_resv_wb
  ) && $stable(
      i_resv_c1
  ) && $stable(
      i_resv_c2
  ) && $past(
      room_base >= 0
  ) |-> room_base >= 0);
  a_amo_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ({1'b0, amo_used_r} + {1'b0, pend_amo_r}) <= (AMO_W + 1)'(AMO_CAP));
  a_io_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_t'(used_r[POOL_IO]) <= cap_t'(IO_TRK_CAP) &&
      cap_t'(used_r[POOL_RAS]) <= cap_t'(RAS_TRK_CAP));
  a_free_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> used_r[i_free_pool] != '0);

  // The free count never goes below zero
  a_free_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (CNT_W + 1)'(free_claims[0]) + (CNT_W + 1)'(free_claims[1]) <= (CNT_W + 1)'(free_base));

  // The flags follow the counters while the reservations stay
  room_t room_now[POOLS];

  always_comb begin
    room_now[POOL_C0]  = room_base;
    room_now[POOL_C1]  = room_base + short_c1;
    room_now[POOL_C2]  = room_base + short_c2;
    room_now[POOL_WB]  = room_base + short_wb;
    room_now[POOL_IO]  = room_base;
    room_now[POOL_RAS] = room_base;
  end

  for (genvar p = 0; p < POOLS; p++) begin : g_flag_asserts
    a_room_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && $stable(i_resv_wb) && $stable(i_resv_c1) && $stable(i_resv_c2) |->
        (room1_r[p] == (room_now[p] >= room_t'(1))) && (room2_r[p] == (room_now[p] >= room_t'(2))));
  end
  a_short_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $stable(i_resv_c1) && $stable(i_resv_c2) |->
      (short_c1_r == (short_c1 > 0)) && (short_c2_r == (short_c2 > 0)));
  a_cap_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |->
      (amo_room1_r == (({1'b0, amo_used_r} + {1'b0, pend_amo_r}) < (AMO_W + 1)'(AMO_CAP))) &&
      (amo_room2_r == (({1'b0, amo_used_r} + {1'b0, pend_amo_r}) < (AMO_W + 1)'(AMO_CAP - 1))) &&
      (io_cap_r == (cap_t'(used_r[POOL_IO]) < cap_t'(IO_TRK_CAP))) &&
      (ras_cap_r == (cap_t'(used_r[POOL_RAS]) < cap_t'(RAS_TRK_CAP))));
`endif

endmodule
