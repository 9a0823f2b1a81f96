// Tracker accounting of the request intake. A pool claims a tracker when it
// is allocated one or when a grant reserves one for a resend, and free_r
// counts the trackers nobody has claimed. The room of a pool is every free
// tracker less the unmet reservations of the other pools.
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
    input logic  [WQ_N-1:0] i_gsel,
    input logic             i_free_valid,
    input pool_e            i_free_pool,
    input logic             i_free_amo,

    // Room
    output logic [      POOLS-1:0] o_can1,
    output logic [      POOLS-1:0] o_can_new,
    output logic [QOS_CLASSES-1:0] o_pend_nz,
    output logic                   o_pend_amo_nz,
    output logic                   o_amo_room1,
    output logic                   o_amo_new,
    output logic                   o_io_cap_ok,
    output logic                   o_ras_cap_ok
);

  localparam int unsigned CNT_W = $clog2(TRACKERS + 1);
  localparam int unsigned ROOM_W = CNT_W + 3;
  localparam int unsigned AMO_W = $clog2(AMO_CAP + 1);
  localparam int unsigned WQ_AMO = WQ_N - 1;

  typedef logic [CNT_W-1:0] cnt_t;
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

  cnt_t used_r[POOLS];
  cnt_t pend_r[QOS_CLASSES];
  logic [AMO_W-1:0] pend_amo_r;
  logic [AMO_W-1:0] amo_used_r;
  cnt_t free_r;

  room_t short_c1;
  room_t short_c2;
  room_t short_wb;
  room_t room_base;
  room_t room[POOLS];
  logic amo_room2;
  logic grant_amo;
  logic [WQ_N-1:0] grant_q;
  logic alloc_new_claim;
  cnt_t free_base;
  logic [1:0] free_claims;

  // Room per pool
  assign short_c1  = shortfall(i_resv_c1, used_r[POOL_C1] + pend_r[1]);
  assign short_c2  = shortfall(i_resv_c2, used_r[POOL_C2] + pend_r[2]);
  assign short_wb  = shortfall(i_resv_wb, used_r[POOL_WB]);
  assign room_base = room_t'(free_r) - short_c1 - short_c2 - short_wb;

  always_comb begin
    room[POOL_C0]  = room_base;
    room[POOL_C1]  = room_base + short_c1;
    room[POOL_C2]  = room_base + short_c2;
    room[POOL_WB]  = room_base + short_wb;
    room[POOL_IO]  = room_base;
    room[POOL_RAS] = room_base;
    for (int unsigned p = 0; p < POOLS; p++) begin
      o_can1[p] = (room[p] > room_t'(0));
    end
    for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
      o_pend_nz[c] = (pend_r[c] != '0);
    end
  end

  assign o_pend_amo_nz = (pend_amo_r != '0);
  assign o_amo_room1   = ({1'b0, amo_used_r} + {1'b0, pend_amo_r}) < (AMO_W + 1)'(AMO_CAP);
  assign amo_room2     = ({1'b0, amo_used_r} + {1'b0, pend_amo_r}) < (AMO_W + 1)'(AMO_CAP - 1);
  assign o_io_cap_ok   = (used_r[POOL_IO] < cnt_t'(IO_TRK_CAP));
  assign o_ras_cap_ok  = (used_r[POOL_RAS] < cnt_t'(RAS_TRK_CAP));

  // Room left for a new request once this cycle's grant has claimed its
  // tracker. A class 1 or 2 grant takes from its own reservation first,
  // which leaves the other pools' room as it was.
  always_comb begin
    for (int unsigned p = 0; p < POOLS; p++) begin
      logic dec;
      dec = i_grant_now;
      if ((i_gsel[1] && (pool_e'(p) != POOL_C1) && (short_c1 > room_t'(0))) ||
          (i_gsel[2] && (pool_e'(p) != POOL_C2) && (short_c2 > room_t'(0)))) begin
        dec = 1'b0;
      end
      o_can_new[p] = ((room[p] - room_t'(dec)) > room_t'(0));
    end
  end

  assign grant_amo = i_grant_now && i_gsel[WQ_AMO];
  assign o_amo_new = grant_amo ? amo_room2 : o_amo_room1;

  // Accounting updates
  assign alloc_new_claim = i_alloc_valid && !i_alloc_granted;
  assign free_base = free_r + cnt_t'(i_free_valid);
  assign free_claims = {alloc_new_claim, i_grant_now};
  assign grant_q = i_grant_now ? i_gsel : '0;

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
    end else begin
      for (int unsigned p = 0; p < POOLS; p++) begin
        used_r[p] <= step_cnt(
            used_r[p],
            i_alloc_valid && (i_alloc_pool == pool_e'(p)),
            i_free_valid && (i_free_pool == pool_e'(p))
        );
      end
      for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
        pend_r[c] <= step_cnt(
            pend_r[c],
            grant_q[c],
            i_alloc_valid && i_alloc_granted && !i_alloc_amo && (i_alloc_cls == 2'(c))
        );
      end
      pend_amo_r <= step_amo(
          pend_amo_r, grant_q[WQ_AMO], i_alloc_valid && i_alloc_granted && i_alloc_amo
      );
      amo_used_r <= step_amo(amo_used_r, i_alloc_valid && i_alloc_amo, i_free_valid && i_free_amo);
      case (free_claims)
        2'b00:   free_r <= free_base;
        2'b11:   free_r <= free_base - cnt_t'(2);
        default: free_r <= free_base - 1'b1;
      endcase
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
      used_r[POOL_IO] <= cnt_t'(IO_TRK_CAP) && used_r[POOL_RAS] <= cnt_t'(RAS_TRK_CAP));
  a_free_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> used_r[i_free_pool] != '0);
`endif

endmodule
