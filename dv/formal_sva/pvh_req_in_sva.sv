// Simulation form of the pvh_req_in proofs, bound into the request intake.
// A shadow queue per source holds every accepted request until its one
// decision, and counters follow credits, grants and the trackers claimed
// by each pool. A copy of the unit's response queue tells how many RETRYs
// of a source are decided but not yet seen on the port.
module pvh_req_in_sva
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS   = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input cfg_t                  i_cfg,
    input logic                  i_req_valid,
    input logic                  o_req_ready,
    input req_msg_t              i_req,
    input logic     [AGENTS-1:0] o_req_crd,
    input logic                  i_rsp_in_valid,
    input agent_t                i_rsp_in_src,
    input logic                  o_rsp_in_ok,
    input logic                  o_rsp_in_ready,
    input logic     [AGENTS-1:0] o_rsp_in_crd,
    input logic                  i_dat_in_valid,
    input agent_t                i_dat_in_src,
    input logic                  o_dat_in_ok,
    input logic                  o_dat_in_ready,
    input logic     [AGENTS-1:0] o_dat_in_crd,
    input logic                  o_io_ready,
    input trk_t                  o_io_trk,
    input logic                  o_ras_ready,
    input trk_t                  o_ras_trk,
    input logic                  pick_valid,
    input trk_req_t              pick_req,
    input logic                  pick_granted,
    input logic                  o_alloc_valid,
    input trk_req_t              o_alloc,
    input trk_t                  o_alloc_tracker,
    input trk_t                  i_alloc_trk,
    input logic                  i_alloc_avail,
    input logic                  granted_head,
    input logic                  i_free_valid,
    input pool_e                 i_free_pool,
    input logic                  i_free_amo,
    input logic                  o_rsp_valid,
    input logic                  i_rsp_ready,
    input rsp_msg_t              o_rsp,
    input logic                  rsp_push,
    input rsp_msg_t              rsp_nxt
);

  localparam int unsigned POOLS = 6;

  typedef struct packed {
    req_op_e    op;
    logic [1:0] cls;
    logic       granted;
    txn_t       txn;
    line_addr_t addr;
  } shadow_t;

  function automatic logic [1:0] qos_class(qos_t qos);
    return (qos == 2'd3) ? 2'd2 : qos;
  endfunction

  function automatic logic is_wb(req_op_e op);
    return (op == REQ_PUTX) || (op == REQ_EJECT);
  endfunction

  function automatic pool_e class_pool(logic [1:0] cls);
    case (cls)
      2'd1: return POOL_C1;
      2'd2: return POOL_C2;
      default: return POOL_C0;
    endcase
  endfunction

  function automatic int shortfall(int resv, int have);
    return (resv > have) ? resv - have : 0;
  endfunction

  // Port events. A RETRY or grant is seen when it first shows on the port.
  logic rsp_hold_r;
  logic rsp_new;
  logic retry_new;
  logic grant_new;
  logic agent_alloc;

  assign rsp_new     = o_rsp_valid && !rsp_hold_r;
  assign retry_new   = rsp_new && (o_rsp.op == RSP_RETRY);
  assign grant_new   = rsp_new && (o_rsp.op == RSP_CRD_GRANT);
  assign agent_alloc = pick_valid && (pick_req.pool != POOL_IO) && (pick_req.pool != POOL_RAS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_hold_r <= 1'b0;
    end else begin
      rsp_hold_r <= o_rsp_valid && !i_rsp_ready;
    end
  end

  // Model state
  shadow_t sq[AGENTS][$];
  int agent_req[AGENTS];
  int agent_rsp[AGENTS];
  int agent_dat[AGENTS];
  int owed[AGENTS][QOS_CLASSES];
  int amo_owed[AGENTS];
  int used[POOLS];
  int amo_used[QOS_CLASSES];
  int pend[AGENTS][QOS_CLASSES];
  int pend_amo[AGENTS];

  // Response queue copy, and the RETRYs and grants in it not yet seen
  rsp_msg_t rsp_q[$];
  int retry_pending[AGENTS];
  int grant_pending[AGENTS][QOS_CLASSES];
  int amo_grant_pending[AGENTS];
  logic rsp_q_match;

  always_comb begin
    rsp_q_match = (o_rsp_valid == (rsp_q.size() > 0)) && (!o_rsp_valid || (o_rsp == rsp_q[0]));
    for (int s = 0; s < AGENTS; s++) begin
      amo_grant_pending[s] = 0;
      for (int c = 0; c < QOS_CLASSES; c++) begin
        grant_pending[s][c] = 0;
      end
    end
    for (int i = 0; i < rsp_q.size(); i++) begin
      if (((i > 0) || !rsp_hold_r) && (rsp_q[i].op == RSP_CRD_GRANT) &&
          (int'(rsp_q[i].dst) < AGENTS)) begin
        if (rsp_q[i].amo) begin
          amo_grant_pending[rsp_q[i].dst]++;
        end else if (int'(rsp_q[i].qos) < QOS_CLASSES) begin
          grant_pending[rsp_q[i].dst][rsp_q[i].qos]++;
        end
      end
    end
    for (int s = 0; s < AGENTS; s++) begin
      retry_pending[s] = 0;
      for (int i = 0; i < rsp_q.size(); i++) begin
        if (((i > 0) || !rsp_hold_r) && (rsp_q[i].op == RSP_RETRY) &&
            (rsp_q[i].dst == agent_t'(s))) begin
          retry_pending[s]++;
        end
      end
    end
  end

  // Decisions of this cycle, checked against the shadow queues. An
  // allocation takes the entry behind the RETRYs not yet seen.
  logic [AGENTS-1:0] pop_retry;
  logic [AGENTS-1:0] pop_alloc;
  logic [AGENTS-1:0] over_pop;
  shadow_t retry_head[AGENTS];
  shadow_t alloc_head[AGENTS];
  shadow_t alloc_sh;

  always_comb begin
    alloc_sh = '0;
    for (int s = 0; s < AGENTS; s++) begin
      int ahead;
      int depth;
      pop_retry[s] = retry_new && (o_rsp.dst == agent_t'(s));
      pop_alloc[s] = agent_alloc && (pick_req.src == agent_t'(s));
      ahead = retry_pending[s];
      depth = sq[s].size();
      over_pop[s] = (ahead + (pop_alloc[s] ? 1 : 0)) > depth;
      retry_head[s] = '0;
      alloc_head[s] = '0;
      if (depth > 0) begin
        retry_head[s] = sq[s][0];
      end
      if (depth > ahead) begin
        alloc_head[s] = sq[s][ahead];
      end
      if (pop_alloc[s]) begin
        alloc_sh = alloc_head[s];
      end
    end
  end

  // Grants outstanding as the intake counts them, per source, from the
  // cycle each is queued. A resend marked granted takes one only if its own
  // source holds one of its kind. Otherwise it is handled as a new request,
  // which may be retried, so a RETRY decided for it clears its mark in the
  // shadow queue.
  int grant_out_src[AGENTS][QOS_CLASSES];
  int grant_out_amo_src[AGENTS];
  int grant_out[QOS_CLASSES];
  int grant_out_amo;
  int alloc_src;
  logic alloc_grant_used;
  logic retry_push;
  logic retry_unmark;

  function automatic logic grant_left(shadow_t e, int out_cls[QOS_CLASSES], int out_amo);
    return e.granted && !is_wb(e.op) && (((e.op == REQ_ATOMIC) ? out_amo : out_cls[e.cls]) > 0);
  endfunction

  always_comb begin
    grant_out_amo = 0;
    for (int c = 0; c < QOS_CLASSES; c++) begin
      grant_out[c] = 0;
    end
    alloc_src = 0;
    for (int s = 0; s < AGENTS; s++) begin
      for (int c = 0; c < QOS_CLASSES; c++) begin
        grant_out_src[s][c] = pend[s][c] + grant_pending[s][c];
        grant_out[c] += grant_out_src[s][c];
      end
      grant_out_amo_src[s] = pend_amo[s] + amo_grant_pending[s];
      grant_out_amo += grant_out_amo_src[s];
      if (pop_alloc[s]) begin
        alloc_src = s;
      end
    end
    alloc_grant_used = agent_alloc &&
        grant_left(alloc_sh, grant_out_src[alloc_src], grant_out_amo_src[alloc_src]);
    retry_push = rsp_push && (rsp_nxt.op == RSP_RETRY);
    retry_unmark = 1'b0;
    for (int s = 0; s < AGENTS; s++) begin
      if (retry_push && (rsp_nxt.dst == agent_t'(s)) && (sq[s].size() > retry_pending[s])) begin
        retry_unmark = sq[s][retry_pending[s]].granted &&
            !grant_left(sq[s][retry_pending[s]], grant_out_src[s], grant_out_amo_src[s]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < AGENTS; s++) begin
        sq[s].delete();
        agent_req[s] <= 0;
        agent_rsp[s] <= 0;
        agent_dat[s] <= 0;
        amo_owed[s]  <= 0;
        pend_amo[s]  <= 0;
        for (int c = 0; c < QOS_CLASSES; c++) begin
          owed[s][c] <= 0;
          pend[s][c] <= 0;
        end
      end
      for (int p = 0; p < POOLS; p++) begin
        used[p] <= 0;
      end
      for (int c = 0; c < QOS_CLASSES; c++) begin
        amo_used[c] <= 0;
      end
      rsp_q.delete();
    end else begin
      for (int s = 0; s < AGENTS; s++) begin
        logic mine;
        logic to_me;
        mine  = i_req_valid && o_req_ready && (i_req.src == agent_t'(s)) && (agent_req[s] > 0);
        to_me = o_rsp.dst == agent_t'(s);
        if (retry_unmark && (rsp_nxt.dst == agent_t'(s))) begin
          sq[s][retry_pending[s]].granted = 1'b0;
        end
        if (pop_alloc[s] && (sq[s].size() > retry_pending[s])) begin
          sq[s].delete(retry_pending[s]);
        end
        if (pop_retry[s] && (sq[s].size() > 0)) begin
          void'(sq[s].pop_front());
        end
        if (mine) begin
          sq[s].push_back('{op: i_req.op, cls: qos_class(i_req.qos), granted: i_req.granted,
                          txn: i_req.txn, addr: i_req.addr});
        end
        agent_req[s] <= agent_req[s] + int'(o_req_crd[s]) - int'(mine);
        agent_rsp[s] <= agent_rsp[s] + int'(o_rsp_in_crd[s]) -
            int'(i_rsp_in_valid && o_rsp_in_ready && (i_rsp_in_src == agent_t'(s)) &&
                 (agent_rsp[s] > 0));
        agent_dat[s] <= agent_dat[s] + int'(o_dat_in_crd[s]) -
            int'(i_dat_in_valid && o_dat_in_ready && (i_dat_in_src == agent_t'(s)) &&
                 (agent_dat[s] > 0));
        for (int c = 0; c < QOS_CLASSES; c++) begin
          owed[s][c] <= owed[s][c] + int'(retry_new && to_me && !o_rsp.amo && (o_rsp.qos == 2'(c)))
              - int'(grant_new && to_me && !o_rsp.amo && (o_rsp.qos == 2'(c)));
        end
        amo_owed[s] <= amo_owed[s] + int'(retry_new && to_me && o_rsp.amo)
            - int'(grant_new && to_me && o_rsp.amo);
        for (int c = 0; c < QOS_CLASSES; c++) begin
          pend[s][c] <= pend[s][c] + int'(grant_new && to_me && !o_rsp.amo && (o_rsp.qos == 2'(c)))
              - int'(alloc_grant_used && pop_alloc[s] && (alloc_sh.op != REQ_ATOMIC) &&
                     (alloc_sh.cls == 2'(c)));
        end
        pend_amo[s] <= pend_amo[s] + int'(grant_new && to_me && o_rsp.amo)
            - int'(alloc_grant_used && pop_alloc[s] && (alloc_sh.op == REQ_ATOMIC));
      end
      for (int p = 0; p < POOLS; p++) begin
        used[p] <= used[p] + int'(pick_valid && (pick_req.pool == pool_e'(p)))
            - int'(i_free_valid && (i_free_pool == pool_e'(p)));
      end
      for (int c = 0; c < QOS_CLASSES; c++) begin
        amo_used[c] <= amo_used[c]
            + int'(agent_alloc && (alloc_sh.op == REQ_ATOMIC) && (pick_req.pool == class_pool(
            2'(c)
        ))) - int'(i_free_valid && i_free_amo && (i_free_pool == class_pool(
            2'(c)
        )));
      end
      if (o_rsp_valid && i_rsp_ready && (rsp_q.size() > 0)) begin
        void'(rsp_q.pop_front());
      end
      if (rsp_push) begin
        rsp_q.push_back(rsp_nxt);
      end
    end
  end

  // Trackers held by the pools and by the grants outstanding, and the part
  // of each reservation that they leave unmet
  function automatic int claimed_and_short(int held[POOLS], int out[QOS_CLASSES], int out_amo);
    int sum;
    sum = out[0] + out[1] + out[2] + out_amo;
    for (int p = 0; p < POOLS; p++) begin
      sum += held[p];
    end
    sum += shortfall(int'(i_cfg.resv_wb), held[POOL_WB]);
    sum += shortfall(int'(i_cfg.resv_c1), held[POOL_C1] + out[1]);
    sum += shortfall(int'(i_cfg.resv_c2), held[POOL_C2] + out[2]);
    return sum;
  endfunction

  // Checks read from the model through signals, so the assertions sample
  // the model as they sample the ports. The claims of this cycle, without
  // its frees, give claimed_next.
  int sq_cnt  [AGENTS];
  int used_next[POOLS];
  int out_next[QOS_CLASSES];
  int out_amo_next;
  int claimed;
  int claimed_next;
  int taken;
  int amo_in_flight;
  logic grant_push;

  always_comb begin
    for (int s = 0; s < AGENTS; s++) begin
      sq_cnt[s] = sq[s].size();
    end
    grant_push = rsp_push && (rsp_nxt.op == RSP_CRD_GRANT);
    for (int p = 0; p < POOLS; p++) begin
      used_next[p] = used[p] + int'(pick_valid && (pick_req.pool == pool_e'(p)));
    end
    for (int c = 0; c < QOS_CLASSES; c++) begin
      out_next[c] = grant_out[c] + int'(grant_push && !rsp_nxt.amo && (rsp_nxt.qos == 2'(c))) -
          int'(alloc_grant_used && (alloc_sh.op != REQ_ATOMIC) && (alloc_sh.cls == 2'(c)));
    end
    out_amo_next = grant_out_amo + int'(grant_push && rsp_nxt.amo) -
        int'(alloc_grant_used && (alloc_sh.op == REQ_ATOMIC));
    claimed = claimed_and_short(used, grant_out, grant_out_amo);
    claimed_next = claimed_and_short(used_next, out_next, out_amo_next);
    taken = grant_out[0] + grant_out[1] + grant_out[2] + grant_out_amo;
    for (int p = 0; p < POOLS; p++) begin
      taken += used[p];
    end
    amo_in_flight = amo_used[0] + amo_used[1] + amo_used[2] + grant_out_amo;
  end

  for (genvar s = 0; s < AGENTS; s++) begin : g_src
    // Credits held by an agent and its undecided requests fit the queue
    a_req_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        agent_req[s] + sq_cnt[s] - retry_pending[s] <= REQ_CREDITS);
    a_rsp_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) agent_rsp[s] <= RSP_IN_CREDITS);
    a_dat_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) agent_dat[s] <= DAT_IN_CREDITS);

    // Each accepted request is decided once, in order, as it was sent
    a_decided_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !over_pop[s]);
    a_retry_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pop_retry[s] |-> (o_rsp.txn == retry_head[s].txn) && (o_rsp.qos == retry_head[s].cls) &&
                         (o_rsp.amo == (retry_head[s].op == REQ_ATOMIC)));
    a_alloc_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pop_alloc[s] |-> (pick_req.op == trk_op_e'({1'b0, alloc_head[s].op})) &&
                         (pick_req.txn == alloc_head[s].txn) &&
                         (pick_req.qos == alloc_head[s].cls) &&
                         (pick_req.addr == alloc_head[s].addr) &&
                         (pick_req.pool == (is_wb(
        alloc_head[s].op
    ) ? POOL_WB : class_pool(
        alloc_head[s].cls
    ))));

    // A granted resend and a write-back are never retried
    a_never_retried :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pop_retry[s] |-> !retry_head[s].granted && !is_wb(
        retry_head[s].op
    ));

    // A grant goes only to a source owed one of that kind
    a_grant_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant_new && (o_rsp.dst == agent_t'(s)) |->
        (o_rsp.amo ? (amo_owed[s] > 0) : (owed[s][o_rsp.qos] > 0)));
  end

  // A credited RSP or DATA transfer is never taken for a protocol error
  a_rsp_in_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_in_valid && o_rsp_in_ready && (agent_rsp[i_rsp_in_src] > 0) |-> o_rsp_in_ok);
  a_dat_in_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dat_in_valid && o_dat_in_ready && (agent_dat[i_dat_in_src] > 0) |-> o_dat_in_ok);

  // Reservations, while they fit in the trackers: no claim takes a tracker
  // that an unmet reservation needs. RESERVE may be raised while the
  // trackers are busy, and the raised part is then met only as trackers
  // free, so the claims and shortfalls may stay above TRACKERS but must not
  // grow. The intake decides on room flags formed a cycle earlier, so the
  // check waits for RESERVE to be stable over that cycle.
  a_reservations :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(i_cfg.resv_wb) + int'(i_cfg.resv_c1) + int'(i_cfg.resv_c2) <= int'(TRACKERS)) &&
      $stable(
      {i_cfg.resv_wb, i_cfg.resv_c1, i_cfg.resv_c2}
  ) |-> (claimed_next <= int'(TRACKERS)) || (claimed_next <= claimed));
  a_ras_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used[POOL_RAS] <= RAS_TRK_CAP);
  a_io_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used[POOL_IO] <= IO_TRK_CAP);
  // An atomic grant holds its operand entry from the cycle it is queued
  a_amo_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) amo_in_flight <= AMO_CAP);

  // A resend is allocated as granted exactly when its own source holds a
  // grant of its kind
  a_granted_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      agent_alloc |-> (pick_granted == alloc_grant_used));

  // Allocation and the internal sources
  a_alloc_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid |-> i_alloc_avail);
  a_io_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_io_ready == (pick_valid && (pick_req.pool == POOL_IO)));
  a_ras_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ras_ready == (pick_valid && (pick_req.pool == POOL_RAS)));
  a_io_trk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_io_trk == i_alloc_trk) && (o_ras_trk == i_alloc_trk));

  // RSP out: the queue's messages in order, each held until taken, RETRY
  // and CRD_GRANT only
  a_rsp_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_q_match);
  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && (o_rsp == $past(
      o_rsp
  )));
  a_rsp_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid |-> ((o_rsp.op == RSP_RETRY) || (o_rsp.op == RSP_CRD_GRANT)) &&
                      (int'(o_rsp.dst) < AGENTS));

  // The allocation register repeats the pick of the cycle before
  a_alloc_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> (o_alloc_valid == $past(pick_valid)) &&
      (!o_alloc_valid || ((o_alloc == $past(pick_req)) && (o_alloc_tracker == $past(i_alloc_trk)))));

  // The free count never goes below zero, and a granted resend at a queue
  // head always finds a free tracker
  a_free_never_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken <= int'(TRACKERS));
  a_granted_finds_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) granted_head |-> i_alloc_avail);

  // No transfer is taken in reset
  a_reset_ready :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_req_ready && !o_rsp_in_ready && !o_dat_in_ready);

endmodule

bind pvh_req_in pvh_req_in_sva #(
    .AGENTS  (AGENTS),
    .TRACKERS(TRACKERS)
) u_req_in_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (i_cfg),
    .i_req_valid   (i_req_valid),
    .o_req_ready   (o_req_ready),
    .i_req         (i_req),
    .o_req_crd     (o_req_crd),
    .i_rsp_in_valid(i_rsp_in_valid),
    .i_rsp_in_src  (i_rsp_in_src),
    .o_rsp_in_ok   (o_rsp_in_ok),
    .o_rsp_in_ready(o_rsp_in_ready),
    .o_rsp_in_crd  (o_rsp_in_crd),
    .i_dat_in_valid(i_dat_in_valid),
    .i_dat_in_src  (i_dat_in_src),
    .o_dat_in_ok   (o_dat_in_ok),
    .o_dat_in_ready(o_dat_in_ready),
    .o_dat_in_crd  (o_dat_in_crd),
    .o_io_ready    (o_io_ready),
    .o_io_trk      (o_io_trk),
    .o_ras_ready   (o_ras_ready),
    .o_ras_trk     (o_ras_trk),
    .pick_valid     (pick_valid),
    .pick_req       (pick_req),
    .pick_granted   (win_granted),
    .o_alloc_valid  (o_alloc_valid),
    .o_alloc        (o_alloc),
    .o_alloc_tracker(o_alloc_tracker),
    .i_alloc_trk    (i_alloc_trk),
    .i_alloc_avail  (i_alloc_avail),
    .granted_head   ((hd_valid & hd_grant_ok) != '0),
    .i_free_valid  (i_free_valid),
    .i_free_pool   (i_free_pool),
    .i_free_amo    (i_free_amo),
    .o_rsp_valid   (o_rsp_valid),
    .i_rsp_ready   (i_rsp_ready),
    .o_rsp         (o_rsp),
    .rsp_push      (rsp_push),
    .rsp_nxt       (rsp_nxt)
);
