// Request intake and inbound credits. Every agent has a queue of
// REQ_CREDITS requests, and each cycle one queue head or one internal I/O or
// RAS request is given a tracker, or a RETRY when its class may not take
// one. Retried sources wait per class in age order, and a CRD_GRANT reserves
// a tracker for the resend, so a granted request is never retried.
module pvh_req_in
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS   = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // REQ channel
    input  logic                  i_req_valid,
    output logic                  o_req_ready,
    input  req_msg_t              i_req,
    output logic     [AGENTS-1:0] o_req_crd,

    // Credit check and return for RSP in and DATA in
    input  logic                i_rsp_in_valid,
    input  agent_t              i_rsp_in_src,
    output logic                o_rsp_in_ok,
    output logic                o_rsp_in_ready,
    output logic   [AGENTS-1:0] o_rsp_in_crd,
    input  logic                i_dat_in_valid,
    input  agent_t              i_dat_in_src,
    output logic                o_dat_in_ok,
    output logic                o_dat_in_ready,
    output logic   [AGENTS-1:0] o_dat_in_crd,

    // Internal sources, which wait instead of being retried
    input  logic     i_io_valid,
    output logic     o_io_ready,
    input  int_req_t i_io_req,
    output trk_t     o_io_trk,
    input  logic     i_ras_valid,
    output logic     o_ras_ready,
    input  int_req_t i_ras_req,
    output trk_t     o_ras_trk,

    // Tracker allocation
    output logic     o_alloc_valid,
    output trk_req_t o_alloc,
    input  trk_t     i_alloc_trk,
    input  logic     i_alloc_avail,
    input  logic     i_free_valid,
    input  pool_e    i_free_pool,
    input  logic     i_free_amo,

    // RETRY and CRD_GRANT to pvh_fwd
    output logic     o_rsp_valid,
    input  logic     i_rsp_ready,
    output rsp_msg_t o_rsp,

    output err_evt_t o_err,

    output err_cnt_t o_err_cnt
);

  localparam int unsigned SRC_W = (AGENTS > 1) ? $clog2(AGENTS) : 1;
  localparam int unsigned CNT_W = $clog2(TRACKERS + 1);
  localparam int unsigned ROOM_W = CNT_W + 3;
  localparam int unsigned Q_DEPTH = REQ_CREDITS;
  localparam int unsigned QPTR_W = $clog2(Q_DEPTH);
  localparam int unsigned QCNT_W = $clog2(Q_DEPTH + 1);
  localparam int unsigned CRD_W = 3;
  localparam int unsigned RETRY_W = TXN_W + 1;
  localparam int unsigned AGE_W = 16;
  localparam int unsigned AMO_W = $clog2(AMO_CAP + 1);
  localparam int unsigned ARB_N = AGENTS + 2;
  localparam int unsigned ARB_W = $clog2(ARB_N);
  localparam int unsigned ARB_IO = AGENTS;
  localparam int unsigned ARB_RAS = AGENTS + 1;
  localparam int unsigned POOLS = 6;
  localparam int unsigned WQ_N = 4;
  localparam int unsigned WQ_AMO = 3;
  localparam int unsigned WCNT_W = $clog2(AGENTS + 1);
  localparam int unsigned ERR_KINDS = 4;
  localparam int unsigned ERR_PEND_W = 4;

  typedef logic [SRC_W-1:0] src_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic signed [ROOM_W-1:0] room_t;
  typedef logic [AGE_W-1:0] age_t;

  // Queued request; the source is the queue
  typedef struct packed {
    req_op_e    op;
    txn_t       txn;
    line_addr_t addr;
    qos_t       qos;
    logic       granted;
    amo_op_e    amo;
    dword_idx_t dword;
  } q_entry_t;

  typedef struct packed {
    src_t src;
    age_t stamp;
  } waiter_t;

  // Error kinds, also the top nibble of the info field
  localparam int unsigned ERR_REQ_CRD = 0;
  localparam int unsigned ERR_RSP_CRD = 1;
  localparam int unsigned ERR_DAT_CRD = 2;
  localparam int unsigned ERR_GRANT = 3;

  function automatic src_t next_wptr(src_t ptr);
    return (ptr == src_t'(AGENTS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic room_t shortfall(logic [3:0] resv, cnt_t claim);
    room_t resv_w;
    room_t claim_w;
    resv_w  = room_t'(resv);
    claim_w = room_t'(claim);
    return (resv_w > claim_w) ? resv_w - claim_w : room_t'(0);
  endfunction

  function automatic pool_e class_pool(logic [1:0] cls);
    case (cls)
      2'd1: return POOL_C1;
      2'd2: return POOL_C2;
      default: return POOL_C0;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Enable and inbound ready
  // ---------------------------------------------------------------------
  logic en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r <= 1'b0;
    end else begin
      en_r <= i_cfg.enable;
    end
  end

  assign o_req_ready    = i_rst_n && en_r;
  assign o_rsp_in_ready = i_rst_n && en_r;
  assign o_dat_in_ready = i_rst_n && en_r;

  // ---------------------------------------------------------------------
  // Sources: range check and index
  // ---------------------------------------------------------------------
  logic req_src_ok;
  logic rsp_src_ok;
  logic dat_src_ok;
  src_t req_src;
  src_t rsp_src;
  src_t dat_src;

  assign req_src = i_req.src[SRC_W-1:0];
  assign rsp_src = i_rsp_in_src[SRC_W-1:0];
  assign dat_src = i_dat_in_src[SRC_W-1:0];

  if (AGENTS < AGENTS_MAX) begin : g_src_range
    assign req_src_ok = (i_req.src < agent_t'(AGENTS));
    assign rsp_src_ok = (i_rsp_in_src < agent_t'(AGENTS));
    assign dat_src_ok = (i_dat_in_src < agent_t'(AGENTS));
  end else begin : g_src_full
    assign req_src_ok = 1'b1;
    assign rsp_src_ok = 1'b1;
    assign dat_src_ok = 1'b1;
  end

  // ---------------------------------------------------------------------
  // Inbound credits. A source holds held_r credits; owed_r are returned
  // credits not yet pulsed, one per cycle a source.
  // ---------------------------------------------------------------------
  logic [CRD_W-1:0] req_held_r[AGENTS];
  logic [CRD_W-1:0] req_owed_r[AGENTS];
  logic [AGENTS-1:0] req_crd_r;
  logic [CRD_W-1:0] rsp_held_r[AGENTS];
  logic [CRD_W-1:0] rsp_owed_r[AGENTS];
  logic [AGENTS-1:0] rsp_crd_r;
  logic [CRD_W-1:0] dat_held_r[AGENTS];
  logic [CRD_W-1:0] dat_owed_r[AGENTS];
  logic [AGENTS-1:0] dat_crd_r;

  logic req_fire;
  logic req_ok;
  logic rsp_fire;
  logic dat_fire;
  logic [AGENTS-1:0] req_take;
  logic [AGENTS-1:0] req_ret;
  logic [AGENTS-1:0] rsp_take;
  logic [AGENTS-1:0] dat_take;

  assign req_fire = i_req_valid && o_req_ready;
  assign req_ok = req_src_ok && (req_held_r[req_src] != '0);
  assign o_rsp_in_ok = rsp_src_ok && (rsp_held_r[rsp_src] != '0);
  assign o_dat_in_ok = dat_src_ok && (dat_held_r[dat_src] != '0);
  assign rsp_fire = i_rsp_in_valid && o_rsp_in_ready;
  assign dat_fire = i_dat_in_valid && o_dat_in_ready;

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      req_take[s] = req_fire && req_ok && (req_src == src_t'(s));
      rsp_take[s] = rsp_fire && o_rsp_in_ok && (rsp_src == src_t'(s));
      dat_take[s] = dat_fire && o_dat_in_ok && (dat_src == src_t'(s));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        req_held_r[s] <= '0;
        req_owed_r[s] <= CRD_W'(REQ_CREDITS);
        rsp_held_r[s] <= '0;
        rsp_owed_r[s] <= CRD_W'(RSP_IN_CREDITS);
        dat_held_r[s] <= '0;
        dat_owed_r[s] <= CRD_W'(DAT_IN_CREDITS);
      end
      req_crd_r <= '0;
      rsp_crd_r <= '0;
      dat_crd_r <= '0;
    end else begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        // A credit counts as held from the cycle its pulse is driven
        req_held_r[s] <= req_held_r[s] + CRD_W'(req_crd_r[s]) - CRD_W'(req_take[s]);
        rsp_held_r[s] <= rsp_held_r[s] + CRD_W'(rsp_crd_r[s]) - CRD_W'(rsp_take[s]);
        dat_held_r[s] <= dat_held_r[s] + CRD_W'(dat_crd_r[s]) - CRD_W'(dat_take[s]);
        req_crd_r[s] <= en_r && ((req_owed_r[s] != '0) || req_ret[s]);
        rsp_crd_r[s] <= en_r && ((rsp_owed_r[s] != '0) || rsp_take[s]);
        dat_crd_r[s] <= en_r && ((dat_owed_r[s] != '0) || dat_take[s]);
        req_owed_r[s] <= req_owed_r[s] + CRD_W'(req_ret[s])
            - CRD_W'(en_r && ((req_owed_r[s] != '0) || req_ret[s]));
        rsp_owed_r[s] <= rsp_owed_r[s] + CRD_W'(rsp_take[s])
            - CRD_W'(en_r && ((rsp_owed_r[s] != '0) || rsp_take[s]));
        dat_owed_r[s] <= dat_owed_r[s] + CRD_W'(dat_take[s])
            - CRD_W'(en_r && ((dat_owed_r[s] != '0) || dat_take[s]));
      end
    end
  end

  assign o_req_crd = req_crd_r;
  assign o_rsp_in_crd = rsp_crd_r;
  assign o_dat_in_crd = dat_crd_r;

  // ---------------------------------------------------------------------
  // Source queues
  // ---------------------------------------------------------------------
  q_entry_t q_mem_r[AGENTS][Q_DEPTH];
  logic [QPTR_W-1:0] q_rd_r[AGENTS];
  logic [QPTR_W-1:0] q_wr_r[AGENTS];
  logic [QCNT_W-1:0] q_cnt_r[AGENTS];
  q_entry_t q_in;
  q_entry_t head[AGENTS];
  logic [AGENTS-1:0] q_pop;

  assign q_in = '{
          op: i_req.op,
          txn: i_req.txn,
          addr: i_req.addr,
          qos: i_req.qos,
          granted: i_req.granted,
          amo: i_req.amo,
          dword: i_req.dword
      };

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      head[s] = q_mem_r[s][q_rd_r[s]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        q_rd_r[s]  <= '0;
        q_wr_r[s]  <= '0;
        q_cnt_r[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        if (req_take[s]) begin
          q_wr_r[s] <= q_wr_r[s] + 1'b1;
        end
        if (q_pop[s]) begin
          q_rd_r[s] <= q_rd_r[s] + 1'b1;
        end
        q_cnt_r[s] <= q_cnt_r[s] + QCNT_W'(req_take[s]) - QCNT_W'(q_pop[s]);
      end
    end
  end

  // Queue storage holds no control state
  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      if (req_take[s]) begin
        q_mem_r[s][q_wr_r[s]] <= q_in;
      end
    end
  end

  assign req_ret = q_pop;

  // ---------------------------------------------------------------------
  // Tracker accounting. A pool claims a tracker when it is allocated or
  // reserved by a grant; free_r counts trackers nobody has claimed.
  // ---------------------------------------------------------------------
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
  logic [POOLS-1:0] can1;
  logic [QOS_CLASSES-1:0] pend_nz;

  // Class index clamped to the three classes, so no read passes the end
  function automatic logic class_pending(logic [QOS_CLASSES-1:0] vec, logic [1:0] cls);
    logic hit;
    hit = 1'b0;
    for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
      if (cls == 2'(c)) begin
        hit = vec[c];
      end
    end
    return hit;
  endfunction
  logic pend_amo_nz;
  logic amo_room1;
  logic amo_room2;
  logic io_cap_ok;
  logic ras_cap_ok;

  assign short_c1  = shortfall(i_cfg.resv_c1, used_r[POOL_C1] + pend_r[1]);
  assign short_c2  = shortfall(i_cfg.resv_c2, used_r[POOL_C2] + pend_r[2]);
  assign short_wb  = shortfall(i_cfg.resv_wb, used_r[POOL_WB]);
  assign room_base = room_t'(free_r) - short_c1 - short_c2 - short_wb;

  // Trackers a pool may claim: every free one but the unmet reservations
  // of the other pools
  always_comb begin
    room[POOL_C0]  = room_base;
    room[POOL_C1]  = room_base + short_c1;
    room[POOL_C2]  = room_base + short_c2;
    room[POOL_WB]  = room_base + short_wb;
    room[POOL_IO]  = room_base;
    room[POOL_RAS] = room_base;
    for (int unsigned p = 0; p < POOLS; p++) begin
      can1[p] = (room[p] > room_t'(0));
    end
    for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
      pend_nz[c] = (pend_r[c] != '0);
    end
  end

  assign pend_amo_nz = (pend_amo_r != '0);
  assign amo_room1   = ({1'b0, amo_used_r} + {1'b0, pend_amo_r}) < (AMO_W + 1)'(AMO_CAP);
  assign amo_room2   = ({1'b0, amo_used_r} + {1'b0, pend_amo_r}) < (AMO_W + 1)'(AMO_CAP - 1);
  assign io_cap_ok   = (used_r[POOL_IO] < cnt_t'(IO_TRK_CAP));
  assign ras_cap_ok  = (used_r[POOL_RAS] < cnt_t'(RAS_TRK_CAP));

  // ---------------------------------------------------------------------
  // Retry counts and wait queues, one per class and one for atomics. A
  // (source, class) sits in its queue once while it has retries; after a
  // grant it goes to the back if it still has some.
  // ---------------------------------------------------------------------
  logic [RETRY_W-1:0] retry_r[AGENTS][QOS_CLASSES];
  logic [RETRY_W-1:0] amo_retry_r[AGENTS];
  waiter_t wq_mem_r[WQ_N][AGENTS];
  src_t wq_rd_r[WQ_N];
  src_t wq_wr_r[WQ_N];
  logic [WCNT_W-1:0] wq_cnt_r[WQ_N];
  age_t wq_age_r[WQ_N];
  age_t now_r;

  logic [WQ_N-1:0] wq_nz;
  logic [WQ_N-1:0] wq_old;
  src_t wq_head[WQ_N];
  logic [WQ_N-1:0] wq_push;
  logic [WQ_N-1:0] wq_pop;
  src_t wq_push_src;

  always_comb begin
    for (int unsigned q = 0; q < WQ_N; q++) begin
      wq_nz[q]   = (wq_cnt_r[q] != '0);
      wq_old[q]  = wq_nz[q] && (wq_age_r[q] >= i_cfg.age_limit);
      wq_head[q] = wq_mem_r[q][wq_rd_r[q]].src;
    end
  end

  // ---------------------------------------------------------------------
  // Grant choice: among the queues whose head could claim a tracker, the
  // oldest head past the age limit, else the highest class, atomics last.
  // ---------------------------------------------------------------------
  logic [WQ_N-1:0] gcand;
  logic [WQ_N-1:0] gold;
  logic [WQ_N-1:0] gsel;
  logic [1:0] rank[WQ_N];
  logic grant_cand;

  always_comb begin
    gcand[0] = wq_nz[0] && can1[POOL_C0];
    gcand[1] = wq_nz[1] && can1[POOL_C1];
    gcand[2] = wq_nz[2] && can1[POOL_C2];
    gcand[WQ_AMO] = wq_nz[WQ_AMO] && can1[POOL_C0] && amo_room1;
    gold = gcand & wq_old;
    rank[0] = 2'd1;
    rank[1] = 2'd2;
    rank[2] = 2'd3;
    rank[WQ_AMO] = 2'd0;
    gsel = '0;
    if (gold != '0) begin
      for (int unsigned q = 0; q < WQ_N; q++) begin
        gsel[q] = gold[q];
        for (int unsigned r = 0; r < WQ_N; r++) begin
          if (r != q && gold[r] && ((wq_age_r[r] > wq_age_r[q]) ||
              ((wq_age_r[r] == wq_age_r[q]) && (rank[r] > rank[q])))) begin
            gsel[q] = 1'b0;
          end
        end
      end
    end else if (gcand[2]) begin
      gsel[2] = 1'b1;
    end else if (gcand[1]) begin
      gsel[1] = 1'b1;
    end else if (gcand[0]) begin
      gsel[0] = 1'b1;
    end else begin
      gsel[WQ_AMO] = gcand[WQ_AMO];
    end
  end

  assign grant_cand = (gcand != '0);

  // ---------------------------------------------------------------------
  // Queue heads
  // ---------------------------------------------------------------------
  logic rsp_valid_r;
  rsp_msg_t rsp_r;
  logic rsp_free;
  logic [AGENTS-1:0] hd_valid;
  logic [AGENTS-1:0] hd_wb;
  logic [AGENTS-1:0] hd_amo;
  logic [AGENTS-1:0] hd_grant_ok;
  logic [AGENTS-1:0] hd_grant_bad;
  logic [AGENTS-1:0] hd_new_ok;
  logic [AGENTS-1:0] hd_alloc_ok;
  logic [AGENTS-1:0] hd_retry_ok;
  logic [1:0] hd_cls[AGENTS];
  logic [AGENTS-1:0] wb_elig;
  logic any_wb;
  logic grant_now;
  logic grant_amo;
  logic [POOLS-1:0] can_new;
  logic amo_new;
  logic io_elig;
  logic ras_elig;

  assign rsp_free = !rsp_valid_r || i_rsp_ready;

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      hd_valid[s] = en_r && (q_cnt_r[s] != '0);
      hd_wb[s] = (head[s].op == REQ_PUTX) || (head[s].op == REQ_EJECT);
      hd_amo[s] = (head[s].op == REQ_ATOMIC);
      hd_cls[s] = (head[s].qos == 2'd3) ? 2'd2 : head[s].qos;
      hd_grant_ok[s] = head[s].granted && !hd_wb[s] &&
          (hd_amo[s] ? pend_amo_nz : class_pending(pend_nz, hd_cls[s]));
      // Resend without a grant left: handled as a new request, logged
      hd_grant_bad[s] = head[s].granted && !hd_wb[s] && !hd_grant_ok[s];
      wb_elig[s] = hd_valid[s] && hd_wb[s] && can1[POOL_WB] && i_alloc_avail;
    end
  end

  assign any_wb = (wb_elig != '0);

  // A write-back that can go takes the tracker ahead of any grant
  assign grant_now = grant_cand && !any_wb && rsp_free && en_r;
  assign grant_amo = grant_now && gsel[WQ_AMO];

  // Room left for a new request once this cycle's grant has claimed its
  // tracker. A class 1 or 2 grant takes from its own reservation first,
  // which leaves the other pools' room as it was.
  always_comb begin
    for (int unsigned p = 0; p < POOLS; p++) begin
      logic dec;
      dec = grant_now;
      if ((gsel[1] && (pool_e'(p) != POOL_C1) && (short_c1 > room_t'(0))) ||
          (gsel[2] && (pool_e'(p) != POOL_C2) && (short_c2 > room_t'(0)))) begin
        dec = 1'b0;
      end
      can_new[p] = ((room[p] - room_t'(dec)) > room_t'(0));
    end
  end

  assign amo_new = grant_amo ? amo_room2 : amo_room1;

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      hd_new_ok[s] = can_new[class_pool(hd_cls[s])] && (!hd_amo[s] || amo_new);
      hd_alloc_ok[s] = hd_valid[s] && i_alloc_avail &&
          (hd_wb[s] ? can1[POOL_WB] : (hd_grant_ok[s] || hd_new_ok[s]));
      hd_retry_ok[s] = hd_valid[s] && !hd_wb[s] && !hd_grant_ok[s] && !hd_new_ok[s] &&
          rsp_free && !grant_now;
    end
  end

  assign io_elig  = i_io_valid && i_alloc_avail && can_new[POOL_IO] && io_cap_ok;
  assign ras_elig = i_ras_valid && i_alloc_avail && can_new[POOL_RAS] && ras_cap_ok;

  // ---------------------------------------------------------------------
  // One head a cycle
  // ---------------------------------------------------------------------
  logic [ARB_N-1:0] arb_req;
  logic [ARB_N-1:0] arb_grant;
  logic [ARB_W-1:0] arb_index;
  logic arb_valid;
  logic [AGENTS-1:0] win_src;
  logic win_io;
  logic win_ras;
  logic win_alloc;
  logic win_retry;
  logic win_wb;
  logic win_amo;
  logic win_granted;
  logic win_grant_bad;
  logic [1:0] win_cls;
  q_entry_t win_hd;
  src_t win_id;

  always_comb begin
    if (any_wb) begin
      arb_req = {2'b00, wb_elig};
    end else begin
      arb_req = {ras_elig, io_elig, hd_alloc_ok | hd_retry_ok};
    end
  end

  pvh_arb_rr #(
      .N(ARB_N)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (arb_req),
      .i_advance(1'b1),
      .o_grant  (arb_grant),
      .o_index  (arb_index),
      .o_valid  (arb_valid)
  );

  assign win_src = arb_grant[AGENTS-1:0];
  assign win_io  = arb_grant[ARB_IO];
  assign win_ras = arb_grant[ARB_RAS];

  always_comb begin
    win_hd = '0;
    win_wb = 1'b0;
    win_amo = 1'b0;
    win_granted = 1'b0;
    win_grant_bad = 1'b0;
    win_cls = '0;
    win_alloc = win_io || win_ras;
    for (int unsigned s = 0; s < AGENTS; s++) begin
      if (win_src[s]) begin
        win_hd = win_hd | head[s];
        win_wb = win_wb | hd_wb[s];
        win_amo = win_amo | hd_amo[s];
        win_granted = win_granted | hd_grant_ok[s];
        win_grant_bad = win_grant_bad | hd_grant_bad[s];
        win_cls = win_cls | hd_cls[s];
        win_alloc = win_alloc | hd_alloc_ok[s];
      end
    end
  end

  assign win_id = src_t'(arb_index);
  assign win_retry = (win_src != '0) && !win_alloc;
  assign q_pop = win_src;

  // Allocation request
  always_comb begin
    o_alloc = '0;
    if (win_io || win_ras) begin
      o_alloc.op   = win_io ? i_io_req.op : i_ras_req.op;
      o_alloc.txn  = win_io ? i_io_req.tag : i_ras_req.tag;
      o_alloc.addr = win_io ? i_io_req.addr : i_ras_req.addr;
      o_alloc.amo  = AMO_ADD;
      o_alloc.pool = win_io ? POOL_IO : POOL_RAS;
    end else begin
      o_alloc.op = trk_op_e'({1'b0, win_hd.op});
      o_alloc.src = agent_t'(win_id);
      o_alloc.txn = win_hd.txn;
      o_alloc.addr = win_hd.addr;
      o_alloc.qos = win_cls;
      o_alloc.amo = win_hd.amo;
      o_alloc.dword = win_hd.dword;
      o_alloc.pool = win_wb ? POOL_WB : class_pool(win_cls);
    end
  end

  assign o_alloc_valid = arb_valid && win_alloc;
  assign o_io_ready = win_io;
  assign o_ras_ready = win_ras;
  assign o_io_trk = i_alloc_trk;
  assign o_ras_trk = i_alloc_trk;

  // ---------------------------------------------------------------------
  // Accounting updates
  // ---------------------------------------------------------------------
  logic alloc_new_claim;
  logic [WQ_N-1:0] grant_q;
  src_t grant_src;
  logic [1:0] grant_cls;

  assign alloc_new_claim = o_alloc_valid && !win_granted;
  assign grant_q = grant_now ? gsel : '0;

  always_comb begin
    grant_src = '0;
    grant_cls = '0;
    for (int unsigned q = 0; q < WQ_N; q++) begin
      if (gsel[q]) begin
        grant_src = grant_src | wq_head[q];
      end
    end
    if (gsel[1]) begin
      grant_cls = 2'd1;
    end else if (gsel[2]) begin
      grant_cls = 2'd2;
    end
  end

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
        used_r[p] <= used_r[p] + cnt_t'(o_alloc_valid && (o_alloc.pool == pool_e'(p)))
            - cnt_t'(i_free_valid && (i_free_pool == pool_e'(p)));
      end
      for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
        pend_r[c] <= pend_r[c] + cnt_t'(grant_q[c])
            - cnt_t'(o_alloc_valid && win_granted && !win_amo && (win_cls == 2'(c)));
      end
      pend_amo_r <= pend_amo_r + AMO_W'(grant_q[WQ_AMO])
          - AMO_W'(o_alloc_valid && win_granted && win_amo);
      amo_used_r <= amo_used_r + AMO_W'(o_alloc_valid && win_amo)
          - AMO_W'(i_free_valid && i_free_amo);
      free_r <= free_r - cnt_t'(alloc_new_claim) - cnt_t'(grant_now) + cnt_t'(i_free_valid);
    end
  end

  // Retry counts, and the wait-queue pushes they cause. One RSP leaves a
  // cycle, so at most one queue is pushed a cycle.
  always_comb begin
    wq_push = '0;
    wq_pop = grant_q;
    wq_push_src = '0;
    if (win_retry) begin
      wq_push_src = win_id;
      if (win_amo) begin
        wq_push[WQ_AMO] = (amo_retry_r[win_id] == '0);
      end else begin
        for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
          if (win_cls == 2'(c)) begin
            wq_push[c] = (retry_r[win_id][c] == '0);
          end
        end
      end
    end else if (grant_now) begin
      wq_push_src = grant_src;
      if (gsel[WQ_AMO]) begin
        wq_push[WQ_AMO] = (amo_retry_r[grant_src] != RETRY_W'(1'b1));
      end else begin
        for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
          if (grant_cls == 2'(c)) begin
            wq_push[c] = (retry_r[grant_src][c] != RETRY_W'(1'b1));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
          retry_r[s][c] <= '0;
        end
        amo_retry_r[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
          retry_r[s][c] <= retry_r[s][c]
              + RETRY_W'(win_retry && !win_amo && (win_id == src_t'(s)) && (win_cls == 2'(c)))
              - RETRY_W'(grant_q[c] && (grant_src == src_t'(s)));
        end
        amo_retry_r[s] <= amo_retry_r[s] + RETRY_W'(win_retry && win_amo && (win_id == src_t'(s)))
            - RETRY_W'(grant_q[WQ_AMO] && (grant_src == src_t'(s)));
      end
    end
  end

  // Wait queues. wq_age_r is the age of the head, in cycles since it
  // started waiting.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
      for (int unsigned q = 0; q < WQ_N; q++) begin
        wq_rd_r[q]  <= '0;
        wq_wr_r[q]  <= '0;
        wq_cnt_r[q] <= '0;
        wq_age_r[q] <= '0;
      end
    end else begin
      now_r <= now_r + 1'b1;
      for (int unsigned q = 0; q < WQ_N; q++) begin
        if (wq_push[q]) begin
          wq_wr_r[q] <= next_wptr(wq_wr_r[q]);
        end
        if (wq_pop[q]) begin
          wq_rd_r[q] <= next_wptr(wq_rd_r[q]);
        end
        wq_cnt_r[q] <= wq_cnt_r[q] + WCNT_W'(wq_push[q]) - WCNT_W'(wq_pop[q]);
        if (wq_pop[q]) begin
          if (wq_cnt_r[q] > WCNT_W'(1'b1)) begin
            wq_age_r[q] <= now_r + 1'b1 - wq_mem_r[q][next_wptr(wq_rd_r[q])].stamp;
          end else begin
            wq_age_r[q] <= AGE_W'(wq_push[q]);
          end
        end else if (wq_nz[q]) begin
          if (wq_age_r[q] != '1) begin
            wq_age_r[q] <= wq_age_r[q] + 1'b1;
          end
        end else begin
          wq_age_r[q] <= AGE_W'(wq_push[q]);
        end
      end
    end
  end

  // Wait-queue storage holds no control state
  always_ff @(posedge i_clk) begin
    for (int unsigned q = 0; q < WQ_N; q++) begin
      if (wq_push[q]) begin
        wq_mem_r[q][wq_wr_r[q]] <= '{src: wq_push_src, stamp: now_r};
      end
    end
  end

  // ---------------------------------------------------------------------
  // RETRY and CRD_GRANT
  // ---------------------------------------------------------------------
  rsp_msg_t rsp_nxt;

  always_comb begin
    rsp_nxt = '0;
    if (grant_now) begin
      rsp_nxt.op  = RSP_CRD_GRANT;
      rsp_nxt.dst = agent_t'(grant_src);
      rsp_nxt.qos = gsel[WQ_AMO] ? 2'd0 : grant_cls;
      rsp_nxt.amo = gsel[WQ_AMO];
    end else begin
      rsp_nxt.op  = RSP_RETRY;
      rsp_nxt.dst = agent_t'(win_id);
      rsp_nxt.txn = win_hd.txn;
      rsp_nxt.qos = win_cls;
      rsp_nxt.amo = win_amo;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_r <= '0;
    end else if (grant_now || win_retry) begin
      rsp_valid_r <= 1'b1;
      rsp_r <= rsp_nxt;
    end else if (i_rsp_ready) begin
      rsp_valid_r <= 1'b0;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;

  // ---------------------------------------------------------------------
  // Protocol errors. Each kind counts its events not yet reported and keeps
  // the latest one's details; the port reports one event a cycle.
  // ---------------------------------------------------------------------
  logic [ERR_KINDS-1:0] err_hit;
  err_evt_t err_in[ERR_KINDS];
  err_evt_t err_last_r[ERR_KINDS];
  logic [ERR_PEND_W-1:0] err_cnt_r[ERR_KINDS];
  logic [ERR_KINDS-1:0] err_send;
  err_evt_t err_r;

  always_comb begin
    err_hit[ERR_REQ_CRD] = req_fire && !req_ok;
    err_hit[ERR_RSP_CRD] = rsp_fire && !o_rsp_in_ok;
    err_hit[ERR_DAT_CRD] = dat_fire && !o_dat_in_ok;
    err_hit[ERR_GRANT] = arb_valid && win_grant_bad;
    err_in[ERR_REQ_CRD] = '{
        valid: 1'b1,
        kind: ERR_PROTOCOL,
        addr: i_req.addr,
        info: {4'(ERR_REQ_CRD), i_req.src, 5'd0, i_req.op}
    };
    err_in[ERR_RSP_CRD] = '{
        valid: 1'b1,
        kind: ERR_PROTOCOL,
        addr: '0,
        info: {4'(ERR_RSP_CRD), i_rsp_in_src, 8'd0}
    };
    err_in[ERR_DAT_CRD] = '{
        valid: 1'b1,
        kind: ERR_PROTOCOL,
        addr: '0,
        info: {4'(ERR_DAT_CRD), i_dat_in_src, 8'd0}
    };
    err_in[ERR_GRANT] = '{
        valid: 1'b1,
        kind: ERR_PROTOCOL,
        addr: win_hd.addr,
        info: {4'(ERR_GRANT), agent_t'(win_id), 5'd0, win_hd.op}
    };
  end

  always_comb begin
    err_send = '0;
    for (int unsigned k = 0; k < ERR_KINDS; k++) begin
      if ((err_cnt_r[k] != '0) && (err_send == '0)) begin
        err_send[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned k = 0; k < ERR_KINDS; k++) begin
        err_cnt_r[k] <= '0;
      end
      err_r <= '0;
    end else begin
      err_r <= '0;
      for (int unsigned k = 0; k < ERR_KINDS; k++) begin
        if (err_send[k]) begin
          err_r <= err_last_r[k];
        end
        // Saturates only under a flood of errors of every kind
        if (err_hit[k] && (err_cnt_r[k] != '1)) begin
          err_cnt_r[k] <= err_cnt_r[k] + 1'b1 - ERR_PEND_W'(err_send[k]);
        end else if (err_send[k]) begin
          err_cnt_r[k] <= err_cnt_r[k] - 1'b1;
        end
      end
    end
  end

  // Error details hold no control state
  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < ERR_KINDS; k++) begin
      if (err_hit[k]) begin
        err_last_r[k] <= err_in[k];
      end
    end
  end

  assign o_err = err_r;

  // Register fields other units use, and arbiter bits this build leaves
  logic unused_in;
  assign unused_in = ^{i_cfg, can1[POOL_IO], can1[POOL_RAS], arb_index};

  assign o_err_cnt = err_count_one(o_err.valid, o_err.kind);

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

  a_alloc_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> i_alloc_avail);
  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));
  a_one_claim_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({win_retry, o_alloc_valid}));
  a_rsp_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(grant_now && win_retry));
  a_tracker_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claimed_sum == (CNT_W + 4)'(TRACKERS));
  a_reservations_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
      i_cfg.resv_wb
  ) && $stable(
      i_cfg.resv_c1
  ) && $stable(
      i_cfg.resv_c2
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
  a_granted_never_retried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_retry |-> !win_granted && !win_wb);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_req_ready && !o_rsp_in_ready && !o_dat_in_ready);

  for (genvar s = 0; s < AGENTS; s++) begin : g_src_asserts
    a_req_credit_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        4'(req_held_r[s]) + 4'(req_owed_r[s]) + 4'(req_crd_r[s]) + 4'(q_cnt_r[s])
        == 4'(REQ_CREDITS));
    a_rsp_credit_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        4'(rsp_held_r[s]) + 4'(rsp_owed_r[s]) + 4'(rsp_crd_r[s]) == 4'(RSP_IN_CREDITS));
    a_dat_credit_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        4'(dat_held_r[s]) + 4'(dat_owed_r[s]) + 4'(dat_crd_r[s]) == 4'(DAT_IN_CREDITS));
    a_retry_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        retry_r[s][0] != '1 && retry_r[s][1] != '1 && retry_r[s][2] != '1 &&
        amo_retry_r[s] != '1);
  end

  for (genvar q = 0; q < WQ_N; q++) begin : g_wq_asserts
    a_wq_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wq_push[q] |-> (wq_cnt_r[q] < WCNT_W'(AGENTS)) || wq_pop[q]);
    a_wq_pop_nonempty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_pop[q] |-> wq_nz[q]);
  end
`endif

endmodule
