// Formal harness of pvh_req_in at 2 agents and 17 trackers, one more than
// the I/O cap, so both caps can be reached and passed. The agents, the
// tracker pool and the response channel are free inputs held to their
// rules. A shadow queue per source holds every accepted request until its
// one decision (allocation, or RETRY seen on the response port once it
// leaves the unit's response queue), and counters follow credits, grants
// and the trackers of each pool.
module fv_req_in
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS          = 2,
    parameter int unsigned TRACKERS        = IO_TRK_CAP + 1,
    // Four rather than the build's 4 x AGENTS, which keeps the induction
    // as short as before at this size
    parameter int unsigned INT_PASS_GRANTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input logic     i_req_valid,
    input req_msg_t i_req,

    input logic   i_rsp_in_valid,
    input agent_t i_rsp_in_src,
    input logic   i_dat_in_valid,
    input agent_t i_dat_in_src,

    input logic     i_io_valid,
    input int_req_t i_io_req,
    input logic     i_ras_valid,
    input int_req_t i_ras_req,

    input trk_t  i_alloc_trk,
    input logic  i_alloc_avail,
    input logic  i_free_valid,
    input pool_e i_free_pool,
    input logic  i_free_amo,

    input logic i_rsp_ready
);

  localparam int unsigned Q_DEPTH = REQ_CREDITS;
  // Retried requests still in the unit's response queue have already given
  // their credit back, so a shadow queue holds up to RSP_Q more entries
  localparam int unsigned RSP_Q = 2;
  localparam int unsigned SQ_N = Q_DEPTH + RSP_Q;
  localparam int unsigned POOLS = 6;
  localparam int unsigned CNT_W = ($clog2(TRACKERS + 1) > 4) ? $clog2(TRACKERS + 1) : 4;
  // Width of the unit's own tracker counters
  localparam int unsigned DUT_CNT_W = $clog2(TRACKERS + 1);
  localparam int unsigned SUM_W = CNT_W + 5;
  // Retried requests of one kind an agent may hold back for a grant
  localparam int unsigned WAIT_MAX = 16;
  localparam int unsigned OWED_W = 6;

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [OWED_W-1:0] owed_t;

  typedef struct packed {
    req_op_e    op;
    logic [1:0] cls;
    logic       granted;
    txn_t       txn;
    logic [1:0] addr;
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

  // Reservations and the age limit keep the values they start with
  logic [ 3:0] resv_wb_r;
  logic [ 3:0] resv_c1_r;
  logic [ 3:0] resv_c2_r;
  logic [15:0] age_limit_r;

  always_ff @(posedge i_clk) begin
    resv_wb_r   <= resv_wb_r;
    resv_c1_r   <= resv_c1_r;
    resv_c2_r   <= resv_c2_r;
    age_limit_r <= age_limit_r;
  end

  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.enable = i_enable;
    cfg.resv_wb = resv_wb_r;
    cfg.resv_c1 = resv_c1_r;
    cfg.resv_c2 = resv_c2_r;
    cfg.age_limit = age_limit_r;
  end

  // ---------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------
  logic                  req_ready;
  logic     [AGENTS-1:0] req_crd;
  logic                  rsp_in_ok;
  logic                  rsp_in_ready;
  logic     [AGENTS-1:0] rsp_in_crd;
  logic                  dat_in_ok;
  logic                  dat_in_ready;
  logic     [AGENTS-1:0] dat_in_crd;
  logic                  io_ready;
  trk_t                  io_trk;
  logic                  ras_ready;
  trk_t                  ras_trk;
  logic                  alloc_valid;
  trk_req_t              alloc;
  logic                  reg_valid;
  trk_req_t              reg_req;
  trk_t                  reg_trk;
  logic                  rsp_valid;
  rsp_msg_t              rsp;

  pvh_req_in #(
      .AGENTS         (AGENTS),
      .TRACKERS       (TRACKERS),
      .INT_PASS_GRANTS(INT_PASS_GRANTS)
  ) u_req_in (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (req_ready),
      .i_req         (i_req),
      .o_req_crd     (req_crd),
      .i_rsp_in_valid(i_rsp_in_valid),
      .i_rsp_in_src  (i_rsp_in_src),
      .o_rsp_in_ok   (rsp_in_ok),
      .o_rsp_in_ready(rsp_in_ready),
      .o_rsp_in_crd  (rsp_in_crd),
      .i_dat_in_valid(i_dat_in_valid),
      .i_dat_in_src  (i_dat_in_src),
      .o_dat_in_ok   (dat_in_ok),
      .o_dat_in_ready(dat_in_ready),
      .o_dat_in_crd  (dat_in_crd),
      .i_io_valid    (i_io_valid),
      .o_io_ready    (io_ready),
      .i_io_req      (i_io_req),
      .o_io_trk      (io_trk),
      .i_ras_valid   (i_ras_valid),
      .o_ras_ready   (ras_ready),
      .i_ras_req     (i_ras_req),
      .o_ras_trk     (ras_trk),
      .o_pick          (alloc_valid),
      .i_alloc_trk     (i_alloc_trk),
      .i_alloc_avail   (i_alloc_avail),
      .o_alloc_valid   (reg_valid),
      .o_alloc         (reg_req),
      .o_alloc_tracker (reg_trk),
      .i_free_valid  (i_free_valid),
      .i_free_pool   (i_free_pool),
      .i_free_amo    (i_free_amo),
      .o_rsp_valid   (rsp_valid),
      .i_rsp_ready   (i_rsp_ready),
      .o_rsp         (rsp),
      .o_err         (),
      .o_err_cnt     ()
  );

  // The model follows the pick, which the allocation register repeats a
  // cycle later
  assign alloc = u_req_in.pick_req;

  // ---------------------------------------------------------------------
  // Events at the ports
  // ---------------------------------------------------------------------
  logic           req_fire;
  logic           rsp_hold_r;
  rsp_msg_t       rsp_prev_r;
  logic           rsp_new;
  logic           rsp_done;
  logic           retry_new;
  logic           grant_new;
  logic           grant_done;
  logic     [1:0] grant_cls;
  logic           agent_alloc;
  logic     [1:0] req_cls;

  assign req_fire    = i_req_valid && req_ready;
  assign req_cls     = qos_class(i_req.qos);
  assign rsp_new     = rsp_valid && !rsp_hold_r;
  assign rsp_done    = rsp_valid && i_rsp_ready;
  assign retry_new   = rsp_new && (rsp.op == RSP_RETRY);
  assign grant_new   = rsp_new && (rsp.op == RSP_CRD_GRANT);
  assign grant_done  = rsp_done && (rsp.op == RSP_CRD_GRANT);
  assign grant_cls   = rsp.qos;
  assign agent_alloc = alloc_valid && (alloc.pool != POOL_IO) && (alloc.pool != POOL_RAS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_hold_r <= 1'b0;
    end else begin
      rsp_hold_r <= rsp_valid && !i_rsp_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_prev_r <= rsp;
  end

  // ---------------------------------------------------------------------
  // Response queue contents, read from the unit. A message is seen by the
  // model when it first shows on the port; the ones behind it, and the head
  // in its first cycle, are not yet seen.
  // ---------------------------------------------------------------------
  rsp_msg_t rq_ent[RSP_Q];
  logic [RSP_Q-1:0] rq_valid;
  logic [RSP_Q-1:0] rq_unseen;
  logic [QOS_CLASSES:0][AGENTS-1:0][2:0] unseen_retry;
  logic [QOS_CLASSES:0][AGENTS-1:0][2:0] unseen_grant;
  logic [AGENTS-1:0][2:0] retry_pending;

  function automatic int unsigned rsp_kind(rsp_msg_t m);
    return m.amo ? QOS_CLASSES : int'(m.qos);
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < RSP_Q; i++) begin
      rq_ent[i] = u_req_in.u_rsp_q.store_r[1'(u_req_in.u_rsp_q.rd_ptr_r+1'(i))];
      rq_valid[i] = (2'(i) < u_req_in.u_rsp_q.count_r);
      rq_unseen[i] = rq_valid[i] && ((i != 0) || !rsp_hold_r);
    end
    for (int unsigned k = 0; k <= QOS_CLASSES; k++) begin
      for (int unsigned a = 0; a < AGENTS; a++) begin
        unseen_retry[k][a] = '0;
        unseen_grant[k][a] = '0;
        for (int unsigned i = 0; i < RSP_Q; i++) begin
          if (rq_unseen[i] && (rq_ent[i].dst == agent_t'(a)) && (rsp_kind(rq_ent[i]) == k)) begin
            unseen_retry[k][a] = unseen_retry[k][a] + 3'(rq_ent[i].op == RSP_RETRY);
            unseen_grant[k][a] = unseen_grant[k][a] + 3'(rq_ent[i].op == RSP_CRD_GRANT);
          end
        end
      end
    end
    for (int unsigned a = 0; a < AGENTS; a++) begin
      retry_pending[a] = '0;
      for (int unsigned k = 0; k <= QOS_CLASSES; k++) begin
        retry_pending[a] = retry_pending[a] + unseen_retry[k][a];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Shadow queues, oldest entry first. The first retry_pending entries of a
  // source are retried but not yet seen, so an allocation takes the entry
  // behind them, and a RETRY seen on the port takes the first.
  // ---------------------------------------------------------------------
  shadow_t sq_r[AGENTS][SQ_N];
  cnt_t [AGENTS-1:0] sq_cnt_r;
  logic [AGENTS-1:0] pop_retry;
  logic [AGENTS-1:0] pop_alloc;
  shadow_t retry_head[AGENTS];
  shadow_t alloc_head[AGENTS];
  shadow_t shadow_in;
  shadow_t sq_nxt[AGENTS][SQ_N];

  assign shadow_in = '{
          op: i_req.op,
          cls: req_cls,
          granted: i_req.granted,
          txn: i_req.txn,
          addr: i_req.addr[1:0]
      };

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      pop_retry[s]  = retry_new && (rsp.dst == agent_t'(s));
      pop_alloc[s]  = agent_alloc && (alloc.src == agent_t'(s));
      retry_head[s] = sq_r[s][0];
      alloc_head[s] = sq_r[s][retry_pending[s]];
    end
  end

  // Drop the seen RETRY at the front and the allocated entry behind the
  // pending ones, then append the new request
  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      shadow_t shifted[SQ_N];
      cnt_t kept;
      logic [2:0] at;
      at = retry_pending[s] - 3'(pop_retry[s]);
      for (int unsigned j = 0; j < SQ_N; j++) begin
        shifted[j] = pop_retry[s] ? ((j + 1 < SQ_N) ? sq_r[s][j+1] : '0) : sq_r[s][j];
      end
      kept = sq_cnt_r[s] - cnt_t'(pop_retry[s]) - cnt_t'(pop_alloc[s]);
      for (int unsigned j = 0; j < SQ_N; j++) begin
        sq_nxt[s][j] = (pop_alloc[s] && (3'(j) >= at)) ?
            ((j + 1 < SQ_N) ? shifted[j+1] : '0) : shifted[j];
        if (req_fire && (i_req.src == agent_t'(s)) && (cnt_t'(j) == kept)) begin
          sq_nxt[s][j] = shadow_in;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        sq_cnt_r[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        sq_cnt_r[s] <= sq_cnt_r[s] + cnt_t'(req_fire && (i_req.src == agent_t'(s))) -
            cnt_t'(pop_retry[s]) - cnt_t'(pop_alloc[s]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      for (int unsigned j = 0; j < SQ_N; j++) begin
        sq_r[s][j] <= sq_nxt[s][j];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Agents: credits held, grants held, retries owed a grant
  // ---------------------------------------------------------------------
  cnt_t [AGENTS-1:0] agent_req_r;
  cnt_t [AGENTS-1:0] agent_rsp_r;
  cnt_t [AGENTS-1:0] agent_dat_r;
  cnt_t [AGENTS-1:0][QOS_CLASSES-1:0] grant_r;
  cnt_t [AGENTS-1:0] amo_grant_r;
  owed_t [AGENTS-1:0][QOS_CLASSES-1:0] owed_r;
  owed_t [AGENTS-1:0] amo_owed_r;
  logic rsp_in_fire;
  logic dat_in_fire;

  assign rsp_in_fire = i_rsp_in_valid && rsp_in_ready;
  assign dat_in_fire = i_dat_in_valid && dat_in_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        agent_req_r[s] <= '0;
        agent_rsp_r[s] <= '0;
        agent_dat_r[s] <= '0;
        for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
          grant_r[s][c] <= '0;
          owed_r[s][c]  <= '0;
        end
        amo_grant_r[s] <= '0;
        amo_owed_r[s]  <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        logic mine;
        logic sent;
        logic to_me;
        logic done_to_me;
        mine = req_fire && (i_req.src == agent_t'(s));
        sent = mine && i_req.granted;
        to_me = rsp.dst == agent_t'(s);
        done_to_me = grant_done && to_me;
        agent_req_r[s] <= agent_req_r[s] + cnt_t'(req_crd[s]) - cnt_t'(mine);
        agent_rsp_r[s] <= agent_rsp_r[s] + cnt_t'(rsp_in_crd[s])
            - cnt_t'(rsp_in_fire && (i_rsp_in_src == agent_t'(s)));
        agent_dat_r[s] <= agent_dat_r[s] + cnt_t'(dat_in_crd[s])
            - cnt_t'(dat_in_fire && (i_dat_in_src == agent_t'(s)));
        for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
          grant_r[s][c] <= grant_r[s][c]
              + cnt_t'(done_to_me && !rsp.amo && (grant_cls == 2'(c)))
              - cnt_t'(sent && (i_req.op != REQ_ATOMIC) && (req_cls == 2'(c)));
          owed_r[s][c] <= owed_r[s][c]
              + owed_t'(retry_new && to_me && !rsp.amo && (rsp.qos == 2'(c)))
              - owed_t'(grant_new && to_me && !rsp.amo && (grant_cls == 2'(c)));
        end
        amo_grant_r[s] <= amo_grant_r[s] + cnt_t'(done_to_me && rsp.amo)
            - cnt_t'(sent && (i_req.op == REQ_ATOMIC));
        amo_owed_r[s] <= amo_owed_r[s] + owed_t'(retry_new && to_me && rsp.amo)
            - owed_t'(grant_new && to_me && rsp.amo);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Trackers claimed by each pool and grants not yet used
  // ---------------------------------------------------------------------
  cnt_t [POOLS-1:0] used_r;
  cnt_t [QOS_CLASSES-1:0] amo_used_r;
  // Grants seen on the port and not yet used, per source and kind (the
  // classes, then atomics), and their sums
  cnt_t [AGENTS-1:0][QOS_CLASSES:0] pend_src_r;
  cnt_t [QOS_CLASSES-1:0] pend_r;
  cnt_t pend_amo_r;
  shadow_t alloc_sh;
  logic [AGENTS-1:0] alloc_hit;
  logic alloc_granted;
  logic alloc_atomic;

  always_comb begin
    alloc_sh = '0;
    for (int unsigned s = 0; s < AGENTS; s++) begin
      if (pop_alloc[s]) begin
        alloc_sh = alloc_head[s];
      end
    end
    for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
      pend_r[c] = '0;
      for (int unsigned s = 0; s < AGENTS; s++) begin
        pend_r[c] = pend_r[c] + pend_src_r[s][c];
      end
    end
    pend_amo_r = '0;
    for (int unsigned s = 0; s < AGENTS; s++) begin
      pend_amo_r = pend_amo_r + pend_src_r[s][QOS_CLASSES];
    end
  end

  // A resend marked granted takes a grant only if its own source holds one
  // of its kind, queued or seen, and is otherwise a new request
  logic grant_left;

  always_comb begin
    logic [SUM_W-1:0] left;
    left = '0;
    for (int unsigned s = 0; s < AGENTS; s++) begin
      for (int unsigned k = 0; k <= QOS_CLASSES; k++) begin
        if (pop_alloc[s] && ((k == QOS_CLASSES) ? (alloc_sh.op == REQ_ATOMIC) :
                             ((alloc_sh.op != REQ_ATOMIC) && (alloc_sh.cls == 2'(k))))) begin
          left = SUM_W'(pend_src_r[s][k]) + SUM_W'(unseen_grant[k][s]);
        end
      end
    end
    grant_left = (left != '0);
  end

  assign alloc_granted = agent_alloc && alloc_sh.granted && !is_wb(alloc_sh.op) && grant_left;
  assign alloc_atomic  = agent_alloc && (alloc_sh.op == REQ_ATOMIC);
  assign alloc_hit = alloc_granted ? pop_alloc : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned p = 0; p < POOLS; p++) begin
        used_r[p] <= '0;
      end
      for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
        amo_used_r[c] <= '0;
      end
      pend_src_r <= '0;
    end else begin
      for (int unsigned p = 0; p < POOLS; p++) begin
        used_r[p] <= used_r[p] + cnt_t'(alloc_valid && (alloc.pool == pool_e'(p)))
            - cnt_t'(i_free_valid && (i_free_pool == pool_e'(p)));
      end
      for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
        amo_used_r[c] <= amo_used_r[c] + cnt_t'(alloc_atomic && (alloc.pool == class_pool(
            2'(c)
        ))) - cnt_t'(i_free_valid && i_free_amo && (i_free_pool == class_pool(
            2'(c)
        )));
      end
      for (int unsigned s = 0; s < AGENTS; s++) begin
        logic to_me;
        to_me = grant_new && (rsp.dst == agent_t'(s));
        for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
          pend_src_r[s][c] <= pend_src_r[s][c] + cnt_t'(to_me && !rsp.amo && (grant_cls == 2'(c)))
              - cnt_t'(alloc_hit[s] && !alloc_atomic && (alloc_sh.cls == 2'(c)));
        end
        pend_src_r[s][QOS_CLASSES] <= pend_src_r[s][QOS_CLASSES] + cnt_t'(to_me && rsp.amo)
            - cnt_t'(alloc_hit[s] && alloc_atomic);
      end
    end
  end

  logic [SUM_W-1:0] used_sum;
  logic [SUM_W-1:0] amo_sum;
  logic [SUM_W-1:0] claimed;
  logic [SUM_W-1:0] short_sum;

  function automatic logic [SUM_W-1:0] shortfall(logic [3:0] resv, cnt_t used, cnt_t pend);
    logic [SUM_W-1:0] have;
    have = SUM_W'(used) + SUM_W'(pend);
    return (SUM_W'(resv) > have) ? SUM_W'(resv) - have : '0;
  endfunction

  always_comb begin
    used_sum = '0;
    for (int unsigned p = 0; p < POOLS; p++) begin
      used_sum = used_sum + SUM_W'(used_r[p]);
    end
    amo_sum = '0;
    for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
      amo_sum = amo_sum + SUM_W'(amo_used_r[c]);
    end
    claimed = used_sum + SUM_W'(pend_r[0]) + SUM_W'(pend_r[1]) + SUM_W'(pend_r[2]) +
        SUM_W'(pend_amo_r);
    short_sum = shortfall(resv_wb_r, used_r[POOL_WB], '0) + shortfall(
        resv_c1_r, used_r[POOL_C1], pend_r[1]) + shortfall(resv_c2_r, used_r[POOL_C2], pend_r[2]);
  end

  // ---------------------------------------------------------------------
  // Unit state as the model sees it, for the induction. A RETRY leaves the
  // unit's queue when it enters the response queue and the shadow queue when
  // it is seen, and a grant claims its tracker before the model sees it.
  // ---------------------------------------------------------------------
  logic [AGENTS-1:0][2:0] dut_q_cnt;
  logic [AGENTS-1:0][1:0] dut_q_rd;
  logic [AGENTS-1:0][1:0] dut_q_wr;
  logic [AGENTS-1:0][2:0] dut_req_held;
  logic [AGENTS-1:0][2:0] dut_req_owed;
  logic [AGENTS-1:0] dut_req_crd;
  logic [AGENTS-1:0][Q_DEPTH-1:0] q_match;
  logic [POOLS-1:0][DUT_CNT_W-1:0] dut_used;
  logic [QOS_CLASSES-1:0][DUT_CNT_W-1:0] dut_pend;
  logic [3:0] dut_pend_amo;
  logic [3:0] dut_amo_used;
  logic [DUT_CNT_W-1:0] dut_free;
  logic dut_room_ok;
  logic [SUM_W-1:0] dut_claimed;

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      dut_q_cnt[s] = u_req_in.u_src.q_cnt_r[s];
      dut_q_rd[s] = u_req_in.u_src.q_rd_r[s];
      dut_q_wr[s] = u_req_in.u_src.q_wr_r[s];
      dut_req_held[s] = u_req_in.u_src.req_held_r[s];
      dut_req_owed[s] = u_req_in.u_src.req_owed_r[s];
      dut_req_crd[s] = u_req_in.u_src.req_crd_r[s];
      for (int unsigned i = 0; i < Q_DEPTH; i++) begin
        shadow_t mine;
        logic [1:0] at;
        at = u_req_in.u_src.q_rd_r[s] + 2'(i);
        mine = sq_r[s][retry_pending[s]+3'(i)];
        q_match[s][i] = (3'(i) >= u_req_in.u_src.q_cnt_r[s]) ||
            ((u_req_in.u_src.q_mem_r[s][at].op == mine.op) &&
             (u_req_in.u_src.q_mem_r[s][at].granted == mine.granted) &&
             (qos_class(u_req_in.u_src.q_mem_r[s][at].qos) == mine.cls) &&
            (u_req_in.u_src.q_mem_r[s][at].txn == mine.txn) &&
            (u_req_in.u_src.q_mem_r[s][at].addr[1:0] == mine.addr));
      end
    end
    for (int unsigned p = 0; p < POOLS; p++) begin
      dut_used[p] = u_req_in.u_pool.used_r[p];
    end
    for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
      dut_pend[c] = u_req_in.u_pool.pend_r[c];
    end
    dut_pend_amo = u_req_in.u_pool.pend_amo_r;
    dut_amo_used = u_req_in.u_pool.amo_used_r;
    dut_free = u_req_in.u_pool.free_r;
    dut_room_ok = (u_req_in.u_pool.room_base >= 0);
    dut_claimed = SUM_W'(dut_free) + SUM_W'(dut_pend_amo) + SUM_W'(dut_pend[0]) +
        SUM_W'(dut_pend[1]) + SUM_W'(dut_pend[2]);
    for (int unsigned p = 0; p < POOLS; p++) begin
      dut_claimed = dut_claimed + SUM_W'(dut_used[p]);
    end
  end

  // Grants not yet used, per source: held by the agent, on the way, or
  // queued in a granted resend
  logic [QOS_CLASSES:0][AGENTS-1:0][SUM_W-1:0] grants_src;
  logic [QOS_CLASSES:0][SUM_W-1:0] grants_out;

  always_comb begin
    for (int unsigned k = 0; k <= QOS_CLASSES; k++) begin
      logic amo_kind;
      amo_kind = (k == QOS_CLASSES);
      grants_out[k] = '0;
      for (int unsigned s = 0; s < AGENTS; s++) begin
        grants_src[k][s] = SUM_W'(rsp_hold_r && (rsp.op == RSP_CRD_GRANT) &&
                                  (rsp.dst == agent_t'(s)) &&
                                  (amo_kind ? rsp.amo : (!rsp.amo && (rsp.qos == 2'(k))))) +
            SUM_W'(amo_kind ? amo_grant_r[s] : grant_r[s][k[1:0]]);
        for (int unsigned i = 0; i < SQ_N; i++) begin
          shadow_t e;
          e = sq_r[s][i];
          if ((4'(i) < sq_cnt_r[s]) && e.granted && !is_wb(
                  e.op
              ) && (amo_kind ?
                    (e.op == REQ_ATOMIC) : ((e.op != REQ_ATOMIC) && (e.cls == 2'(k))))) begin
            grants_src[k][s] = grants_src[k][s] + 1'b1;
          end
        end
        grants_out[k] = grants_out[k] + grants_src[k][s];
      end
    end
  end

  // The unit counts each source's grants from the cycle it queues them
  logic [QOS_CLASSES:0][AGENTS-1:0][SUM_W-1:0] dut_open;
  logic open_ok;

  always_comb begin
    open_ok = 1'b1;
    for (int unsigned s = 0; s < AGENTS; s++) begin
      for (int unsigned k = 0; k <= QOS_CLASSES; k++) begin
        dut_open[k][s] = (k == QOS_CLASSES) ? SUM_W'(u_req_in.u_wait.amo_open_r[s]) :
            SUM_W'(u_req_in.u_wait.open_r[s][k]);
        open_ok = open_ok && (grants_src[k][s] == SUM_W'(pend_src_r[s][k])) &&
            (dut_open[k][s] == (SUM_W'(pend_src_r[s][k]) + SUM_W'(unseen_grant[k][s]))) &&
            (u_req_in.u_wait.open_nz_r[s][k] == (dut_open[k][s] != '0));
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_open : assert (open_ok);
    end
  end

  for (genvar c = 0; c < QOS_CLASSES; c++) begin : g_h_grant
    always_comb begin
      if (i_rst_n) begin
        h_grants : assert (grants_out[c] == SUM_W'(pend_r[c]));
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_amo_grants : assert (grants_out[QOS_CLASSES] == SUM_W'(pend_amo_r));
    end
  end

  for (genvar s = 0; s < AGENTS; s++) begin : g_h_src
    logic q_ok;
    logic retry_ok;
    logic credit_ok;
    logic flags_ok;

    // The head's registered flags match the head entry
    always_comb begin
      req_entry_t e;
      e = u_req_in.u_src.q_mem_r[s][u_req_in.u_src.q_rd_r[s]];
      flags_ok = (u_req_in.q_valid[s] == (dut_q_cnt[s] != '0)) && (!u_req_in.q_valid[s] || (
          (u_req_in.q_wb[s] == is_wb(e.op)) && (u_req_in.q_amo[s] == (e.op == REQ_ATOMIC)) &&
          (u_req_in.q_granted[s] == e.granted) && (u_req_in.q_cls[s] == qos_class(e.qos))));
    end

    always_comb begin
      logic [2:0] ahead;
      q_ok = ((4'(dut_q_cnt[s]) + 4'(retry_pending[s])) == sq_cnt_r[s]) &&
          (dut_q_wr[s] == (dut_q_rd[s] + 2'(dut_q_cnt[s]))) && (sq_cnt_r[s] <= 4'(SQ_N)) &&
          (q_match[s] == '1);
      // Each RETRY not yet seen matches the shadow entry of its turn
      retry_ok = 1'b1;
      ahead = '0;
      for (int unsigned i = 0; i < RSP_Q; i++) begin
        if (rq_unseen[i] && (rq_ent[i].op == RSP_RETRY) && (rq_ent[i].dst == agent_t'(s))) begin
          shadow_t e;
          e = sq_r[s][ahead];
          retry_ok = retry_ok && (rq_ent[i].txn == e.txn) && (rq_ent[i].qos == e.cls) &&
              (rq_ent[i].amo == (e.op == REQ_ATOMIC)) && !e.granted && !is_wb(e.op);
          ahead = ahead + 1'b1;
        end
      end
      credit_ok = (4'(dut_req_held[s]) == agent_req_r[s]) &&
          ((4'(dut_req_held[s]) + 4'(dut_req_owed[s]) + 4'(dut_req_crd[s]) + 4'(dut_q_cnt[s])) ==
           4'(REQ_CREDITS)) &&
          (4'(u_req_in.u_src.rsp_held_r[s]) == agent_rsp_r[s]) &&
          ((4'(u_req_in.u_src.rsp_held_r[s]) + 4'(u_req_in.u_src.rsp_owed_r[s]) + 4'(u_req_in.u_src.rsp_crd_r[s])) ==
           4'(RSP_IN_CREDITS)) &&
          (4'(u_req_in.u_src.dat_held_r[s]) == agent_dat_r[s]) &&
          ((4'(u_req_in.u_src.dat_held_r[s]) + 4'(u_req_in.u_src.dat_owed_r[s]) + 4'(u_req_in.u_src.dat_crd_r[s])) ==
           4'(DAT_IN_CREDITS));
    end

    always_comb begin
      if (i_rst_n) begin
        h_queue : assert (q_ok);
        h_head_flags : assert (flags_ok);
        h_retry_head : assert (retry_ok);
        h_credits : assert (credit_ok);
      end
    end
  end

  for (genvar p = 0; p < POOLS; p++) begin : g_h_pool
    always_comb begin
      if (i_rst_n) begin
        h_used : assert (cnt_t'(dut_used[p]) == used_r[p]);
      end
    end
  end

  for (genvar c = 0; c < QOS_CLASSES; c++) begin : g_h_class
    always_comb begin
      if (i_rst_n) begin
        h_pend :
        assert (cnt_t'(dut_pend[c]) ==
                (pend_r[c] + cnt_t'(unseen_grant[c][0] + unseen_grant[c][1])));
      end
    end
    always_comb begin
      if (i_rst_n) begin
        h_amo_used : assert (amo_used_r[c] <= used_r[class_pool(2'(c))]);
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_pend_amo :
      assert (dut_pend_amo == (pend_amo_r + 4'(unseen_grant[QOS_CLASSES][0] +
                                               unseen_grant[QOS_CLASSES][1])));
    end
  end
  always_comb begin
    if (i_rst_n) begin
      h_amo_sum : assert (SUM_W'(dut_amo_used) == amo_sum);
    end
  end
  always_comb begin
    if (i_rst_n) begin
      h_free : assert (dut_claimed == SUM_W'(TRACKERS));
    end
  end
  always_comb begin
    if (i_rst_n) begin
      h_room : assert (dut_room_ok);
    end
  end

  // Room flags: zero in the first cycle after reset, then the room of the
  // registered counters. The atomic and I/O cap flags are left out after
  // the first cycle, because a wrong cap flag would break this invariant a
  // cycle before the cap itself and the proof would stop here. Each is
  // registered afresh every cycle, so depth 3 closes without them.
  logic after_reset_r;
  logic flags_ok;

  always_ff @(posedge i_clk) begin
    after_reset_r <= !i_rst_n;
  end

  always_comb begin
    logic signed [SUM_W:0] room_now[POOLS];
    logic [POOLS-1:0] flag1;
    logic [POOLS-1:0] flag2;
    for (int unsigned p = 0; p < POOLS; p++) begin
      room_now[p] = (SUM_W + 1)'(u_req_in.u_pool.room_base);
    end
    room_now[POOL_C1] = room_now[POOL_C1] + (SUM_W + 1)'(u_req_in.u_pool.short_c1);
    room_now[POOL_C2] = room_now[POOL_C2] + (SUM_W + 1)'(u_req_in.u_pool.short_c2);
    room_now[POOL_WB] = room_now[POOL_WB] + (SUM_W + 1)'(u_req_in.u_pool.short_wb);
    for (int unsigned p = 0; p < POOLS; p++) begin
      flag1[p] = (room_now[p] >= 1);
      flag2[p] = (room_now[p] >= 2);
    end
    if (after_reset_r) begin
      flags_ok = (u_req_in.u_pool.room1_r == '0) && (u_req_in.u_pool.room2_r == '0) &&
          !u_req_in.u_pool.short_c1_r && !u_req_in.u_pool.short_c2_r &&
          !u_req_in.u_pool.amo_room1_r && !u_req_in.u_pool.amo_room2_r &&
          !u_req_in.u_pool.io_cap_r && !u_req_in.u_pool.ras_cap_r && !reg_valid;
    end else begin
      flags_ok = (u_req_in.u_pool.room1_r == flag1) && (u_req_in.u_pool.room2_r == flag2) &&
          (u_req_in.u_pool.short_c1_r == (u_req_in.u_pool.short_c1 > 0)) &&
          (u_req_in.u_pool.short_c2_r == (u_req_in.u_pool.short_c2 > 0)) &&
          (u_req_in.u_pool.ras_cap_r == (SUM_W'(dut_used[POOL_RAS]) < SUM_W'(RAS_TRK_CAP)));
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_room_flags : assert (flags_ok);
    end
  end
  always_comb begin
    if (i_rst_n) begin
      h_rsp : assert (!rsp_hold_r || rsp_valid);
    end
  end

  // Response queue: pointers, and only RETRY and CRD_GRANT of known kinds
  logic rq_ok;

  always_comb begin
    rq_ok = (u_req_in.u_rsp_q.count_r <= 2'(RSP_Q)) &&
        (u_req_in.u_rsp_q.wr_ptr_r == 1'(u_req_in.u_rsp_q.rd_ptr_r + 1'(u_req_in.u_rsp_q.count_r)));
    for (int unsigned i = 0; i < RSP_Q; i++) begin
      rq_ok = rq_ok && (!rq_valid[i] ||
          (((rq_ent[i].op == RSP_RETRY) || (rq_ent[i].op == RSP_CRD_GRANT)) &&
           (rq_ent[i].dst < agent_t'(AGENTS)) && (rq_ent[i].qos < 2'(QOS_CLASSES)) &&
           ((rq_ent[i].op == RSP_RETRY) || !rq_ent[i].amo || (rq_ent[i].qos == '0))));
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_rsp_queue : assert (rq_ok);
    end
  end

  // Retries owed a grant: the unit counts a RETRY or a grant when it queues
  // the message, and a source waits in a queue while it is owed one
  logic [QOS_CLASSES:0][AGENTS-1:0][8:0] dut_retry;
  logic [QOS_CLASSES:0][AGENTS-1:0][8:0] model_retry;
  logic [QOS_CLASSES:0] wq_ok;

  always_comb begin
    for (int unsigned q = 0; q <= QOS_CLASSES; q++) begin
      logic [1:0] owed_count;
      owed_count = '0;
      for (int unsigned a = 0; a < AGENTS; a++) begin
        // The counts take a retry a cycle late, and the unit's reads add
        // it back
        dut_retry[q][a] = (q == QOS_CLASSES) ?
            (9'(u_req_in.u_wait.amo_retry_r[a]) + 9'(u_req_in.u_wait.late_up_amo[a])) :
            (9'(u_req_in.u_wait.retry_r[a][q]) + 9'(u_req_in.u_wait.late_up[q][a]));
        model_retry[q][a] = 9'((q == QOS_CLASSES) ? amo_owed_r[a] : owed_r[a][q]) +
            9'(unseen_retry[q][a]) - 9'(unseen_grant[q][a]);
        owed_count = owed_count + 2'(dut_retry[q][a] != '0);
      end
      wq_ok[q] = (2'(u_req_in.u_wait.wq_cnt_r[q]) == owed_count) &&
          (u_req_in.u_wait.wq_wr_r[q] == (u_req_in.u_wait.wq_rd_r[q] + 1'(u_req_in.u_wait.wq_cnt_r[q]))) &&
          ((u_req_in.u_wait.wq_cnt_r[q] == '0) ||
           (dut_retry[q][u_req_in.u_wait.wq_mem_r[q][u_req_in.u_wait.wq_rd_r[q]].src] != '0)) &&
          ((u_req_in.u_wait.wq_cnt_r[q] != 2'd2) ||
           (u_req_in.u_wait.wq_mem_r[q][0].src != u_req_in.u_wait.wq_mem_r[q][1].src));
    end
  end

  // A grant not yet seen leaves one retry owed to its source when it shows,
  // counting the messages ahead of it
  logic grant_order_ok;

  always_comb begin
    grant_order_ok = 1'b1;
    for (int unsigned i = 0; i < RSP_Q; i++) begin
      if (rq_unseen[i] && (rq_ent[i].op == RSP_CRD_GRANT)) begin
        logic [OWED_W+1:0] have;
        logic [OWED_W+1:0] taken;
        have = (OWED_W + 2)'(rq_ent[i].amo ? amo_owed_r[rq_ent[i].dst[0]] :
                                              owed_r[rq_ent[i].dst[0]][rq_ent[i].qos]);
        taken = '0;
        for (int unsigned j = 0; j < i; j++) begin
          if (rq_unseen[j] && (rq_ent[j].dst == rq_ent[i].dst) && (rsp_kind(
                  rq_ent[j]
              ) == rsp_kind(
                  rq_ent[i]
              ))) begin
            have  = have + (OWED_W + 2)'(rq_ent[j].op == RSP_RETRY);
            taken = taken + (OWED_W + 2)'(rq_ent[j].op == RSP_CRD_GRANT);
          end
        end
        grant_order_ok = grant_order_ok && (have > taken);
      end
    end
  end

  // Retries owed and retryable requests queued stay within what an agent
  // may have waiting
  logic [QOS_CLASSES:0][AGENTS-1:0][OWED_W:0] waiting;
  logic waiting_ok;

  always_comb begin
    waiting_ok = 1'b1;
    for (int unsigned a = 0; a < AGENTS; a++) begin
      for (int unsigned q = 0; q <= QOS_CLASSES; q++) begin
        waiting[q][a] = (OWED_W + 1)'((q == QOS_CLASSES) ? amo_owed_r[a] : owed_r[a][q]);
        for (int unsigned i = 0; i < SQ_N; i++) begin
          shadow_t e;
          e = sq_r[a][i];
          if ((4'(i) < sq_cnt_r[a]) && !e.granted && !is_wb(
                  e.op
              ) && ((q == QOS_CLASSES) ?
                    (e.op == REQ_ATOMIC) : ((e.op != REQ_ATOMIC) && (e.cls == 2'(q))))) begin
            waiting[q][a] = waiting[q][a] + 1'b1;
          end
        end
        waiting_ok = waiting_ok && (waiting[q][a] <= (OWED_W + 1)'(WAIT_MAX + SQ_N - 1));
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_waiting : assert (waiting_ok);
      h_retry_count : assert (dut_retry == model_retry);
      h_wait_queues : assert (wq_ok == '1);
      h_grant_order : assert (grant_order_ok);
    end
  end

  // Flags registered beside the counters they stand for, the pointer two
  // entries behind each wait queue's head, and the late retry of the
  // counts: at most one source, of a class that exists
  logic flag_regs_ok;

  always_comb begin
    flag_regs_ok = (u_req_in.q_ready == (u_req_in.en_r ? u_req_in.q_valid : '0)) &&
        ((u_req_in.u_wait.late_hit_r & (u_req_in.u_wait.late_hit_r - 1'b1)) == '0) &&
        (u_req_in.u_wait.late_cls_r != 2'd3);
    for (int unsigned q = 0; q <= QOS_CLASSES; q++) begin
      flag_regs_ok = flag_regs_ok &&
          (u_req_in.u_wait.wq_nz_r[q] == (u_req_in.u_wait.wq_cnt_r[q] != '0)) &&
          (32'(u_req_in.u_wait.wq_rd2_r[q]) == ((32'(u_req_in.u_wait.wq_rd_r[q]) + 2) % AGENTS));
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_flag_regs : assert (flag_regs_ok);
    end
  end

  // ---------------------------------------------------------------------
  // Environment rules
  // ---------------------------------------------------------------------
  always_comb begin
    if (i_rst_n) begin
      // Registers: reservations that fit in the trackers
      assume ((SUM_W'(resv_wb_r) + SUM_W'(resv_c1_r) + SUM_W'(resv_c2_r)) <= SUM_W'(TRACKERS));
      // Agents send only with a credit, and resend only with a grant
      assume (!i_req_valid || ((i_req.src < agent_t'(AGENTS)) &&
                               (agent_req_r[i_req.src[0]] != '0)));
      assume (i_req.op <= REQ_ATOMIC);
      assume (i_req.addr[LINE_W-1:2] == '0);
      assume (i_req.txn[TXN_W-1:2] == '0);
      assume (!i_req_valid || !i_req.granted || (!is_wb(
          i_req.op
      ) && ((i_req.op == REQ_ATOMIC) ?
            (amo_grant_r[i_req.src[0]] != '0) : (grant_r[i_req.src[0]][req_cls] != '0))));
      // An agent holds back at most WAIT_MAX retried requests of a kind
      assume (!i_req_valid || i_req.granted || is_wb(
          i_req.op
      ) || ((i_req.op == REQ_ATOMIC) ? (amo_owed_r[i_req.src[0]] < OWED_W'(WAIT_MAX)) :
            (owed_r[i_req.src[0]][req_cls] < OWED_W'(WAIT_MAX))));
      assume (!i_rsp_in_valid || ((i_rsp_in_src < agent_t'(AGENTS)) &&
                                  (agent_rsp_r[i_rsp_in_src[0]] != '0)));
      assume (!i_dat_in_valid || ((i_dat_in_src < agent_t'(AGENTS)) &&
                                  (agent_dat_r[i_dat_in_src[0]] != '0)));
      // Trackers: one is offered only while one is free, and only claimed
      // trackers come back, atomics with their flag
      assume (i_alloc_avail == (used_sum < SUM_W'(TRACKERS)));
      assume (i_alloc_trk < trk_t'(TRACKERS));
      assume (!i_free_valid || ((i_free_pool <= POOL_RAS) && (used_r[i_free_pool] != '0)));
      assume (!i_free_valid || !i_free_amo ||
              ((i_free_pool <= POOL_C2) && (amo_used_r[i_free_pool[1:0]] != '0)));
      assume (!i_free_valid || i_free_amo || (i_free_pool > POOL_C2) ||
              (used_r[i_free_pool] > amo_used_r[i_free_pool[1:0]]));
    end
  end

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
  for (genvar s = 0; s < AGENTS; s++) begin : g_src
    // Credits held by an agent and its undecided requests fit the queue
    a_req_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (agent_req_r[s] + sq_cnt_r[s] - cnt_t'(retry_pending[s])) <= cnt_t'(Q_DEPTH));
    a_rsp_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        agent_rsp_r[s] <= cnt_t'(RSP_IN_CREDITS));
    a_dat_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        agent_dat_r[s] <= cnt_t'(DAT_IN_CREDITS));

    // Each accepted request is decided once, in order, as it was sent
    a_decided_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (cnt_t'(retry_pending[s]) + cnt_t'(pop_alloc[s])) <= sq_cnt_r[s]);
    a_retry_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !pop_retry[s] || ((rsp.txn == retry_head[s].txn) && (rsp.qos == retry_head[s].cls) &&
                          (rsp.amo == (retry_head[s].op == REQ_ATOMIC))));
    a_alloc_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !pop_alloc[s] || ((alloc.op == trk_op_e'({1'b0, alloc_head[s].op})) &&
                          (alloc.txn == alloc_head[s].txn) &&
                          (alloc.qos == alloc_head[s].cls) &&
                          (alloc.addr[1:0] == alloc_head[s].addr) &&
                          (alloc.pool == (is_wb(
        alloc_head[s].op
    ) ? POOL_WB : class_pool(
        alloc_head[s].cls
    )))));

    // A granted resend and a write-back are never retried
    a_never_retried :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !pop_retry[s] || (!retry_head[s].granted && !is_wb(
        retry_head[s].op
    )));

    // A grant goes only to a source owed one of that kind
    a_grant_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(grant_new && (rsp.dst == agent_t'(s))) ||
        (rsp.amo ? (amo_owed_r[s] != '0) : (owed_r[s][grant_cls] != '0)));
  end

  // A credited RSP or DATA transfer is never taken for a protocol error
  a_rsp_in_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rsp_in_fire || rsp_in_ok);
  a_dat_in_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dat_in_fire || dat_in_ok);

  // Reservations: the claims of all pools leave every unmet reservation free
  a_reservations :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (claimed + short_sum) <= SUM_W'(TRACKERS));

  // Caps, on counts the model keeps from the picks, the frees and the
  // grants. Every atomic grant holds an operand entry from the cycle it is
  // queued, so the ones still in the response queue count too.
  logic [SUM_W-1:0] amo_in_flight;

  always_comb begin
    amo_in_flight = amo_sum + SUM_W'(pend_amo_r);
    for (int unsigned a = 0; a < AGENTS; a++) begin
      amo_in_flight = amo_in_flight + SUM_W'(unseen_grant[QOS_CLASSES][a]);
    end
  end

  a_ras_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r[POOL_RAS] <= cnt_t'(RAS_TRK_CAP));
  a_io_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      SUM_W'(used_r[POOL_IO]) <= SUM_W'(IO_TRK_CAP));
  a_amo_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) amo_in_flight <= SUM_W'(AMO_CAP));

  // The allocation register repeats the pick of the cycle before
  logic pick_prev_r;
  trk_req_t pick_req_prev_r;
  trk_t pick_trk_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_prev_r <= 1'b0;
    end else begin
      pick_prev_r <= alloc_valid;
    end
    pick_req_prev_r <= alloc;
    pick_trk_prev_r <= i_alloc_trk;
  end

  a_alloc_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (reg_valid == pick_prev_r) &&
      (!reg_valid || ((reg_req == pick_req_prev_r) && (reg_trk == pick_trk_prev_r))));

  // The free count never goes below zero, in the model and in the unit,
  // and a granted resend at a queue head always finds a free tracker
  a_free_never_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claimed <= SUM_W'(TRACKERS));
  a_free_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((DUT_CNT_W + 1)'(u_req_in.u_pool.free_claims[0]) +
       (DUT_CNT_W + 1)'(u_req_in.u_pool.free_claims[1])) <=
      (DUT_CNT_W + 1)'(u_req_in.u_pool.free_base));
  a_granted_finds_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((u_req_in.hd_valid & u_req_in.hd_grant_ok) == '0) || i_alloc_avail);

  // A resend is allocated as granted exactly when its own source holds a
  // grant of its kind
  a_granted_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !agent_alloc || (u_req_in.win_granted == alloc_granted));

  // Allocation and the internal sources
  a_alloc_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !alloc_valid || i_alloc_avail);
  a_io_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      io_ready == (alloc_valid && (alloc.pool == POOL_IO)));
  a_ras_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ras_ready == (alloc_valid && (alloc.pool == POOL_RAS)));
  a_io_trk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (io_trk == i_alloc_trk) && (ras_trk == i_alloc_trk));

  // RSP out: a message is held until taken, RETRY and CRD_GRANT only
  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rsp_hold_r || (rsp_valid && (rsp == rsp_prev_r)));
  a_rsp_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rsp_valid || (((rsp.op == RSP_RETRY) || (rsp.op == RSP_CRD_GRANT)) &&
                     (rsp.dst < agent_t'(AGENTS))));

  // A waiting I/O or RAS request below its cap is passed by at most
  // INT_PASS_GRANTS grants that take shared room. A class 1 or 2 grant that
  // its own reservation covers does not count.
  localparam int unsigned PASS_W = $clog2(INT_PASS_GRANTS + 1);

  logic grant_shared;
  logic [PASS_W:0] io_passed_r;
  logic [PASS_W:0] ras_passed_r;

  assign grant_shared = u_req_in.grant_now &&
      !(u_req_in.gsel[1] && u_req_in.u_pool.short_c1_r) &&
      !(u_req_in.gsel[2] && u_req_in.u_pool.short_c2_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_io_valid || io_ready) begin
      io_passed_r <= '0;
    end else if (grant_shared && u_req_in.io_cap_ok && (io_passed_r != '1)) begin
      io_passed_r <= io_passed_r + 1'b1;
    end
    if (!i_rst_n || !i_ras_valid || ras_ready) begin
      ras_passed_r <= '0;
    end else if (grant_shared && u_req_in.ras_cap_ok && (ras_passed_r != '1)) begin
      ras_passed_r <= ras_passed_r + 1'b1;
    end
  end

  a_io_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      io_passed_r <= (PASS_W + 1)'(INT_PASS_GRANTS));
  a_ras_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ras_passed_r <= (PASS_W + 1)'(INT_PASS_GRANTS));

  // The unit's own counts are at least the harness's, and due once full
  logic int_pass_ok;

  always_comb begin
    int_pass_ok = (u_req_in.io_pass_r <= PASS_W'(INT_PASS_GRANTS)) &&
        (u_req_in.ras_pass_r <= PASS_W'(INT_PASS_GRANTS)) &&
        (io_passed_r <= (PASS_W + 1)'(u_req_in.io_pass_r)) &&
        (ras_passed_r <= (PASS_W + 1)'(u_req_in.ras_pass_r)) &&
        (u_req_in.io_due_r == (u_req_in.io_pass_r == PASS_W'(INT_PASS_GRANTS))) &&
        (u_req_in.ras_due_r == (u_req_in.ras_pass_r == PASS_W'(INT_PASS_GRANTS)));
  end

  always_comb begin
    if (i_rst_n) begin
      h_int_pass : assert (int_pass_ok);
    end
  end

  // Scenarios the bound reaches
  c_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) retry_new);
  c_grant :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) grant_new);
  c_granted_alloc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) alloc_granted);
  c_grant_and_pick :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_req_in.grant_now && alloc_valid);
  c_free_grant_pick :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_req_in.grant_now && alloc_valid && i_free_valid);
  c_reserved_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (short_sum != '0) && ((claimed + short_sum) == SUM_W'(TRACKERS)));
  c_amo_cap_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) amo_in_flight == SUM_W'(AMO_CAP));
  c_io_cap_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      SUM_W'(used_r[POOL_IO]) == SUM_W'(IO_TRK_CAP));

  // No transfer is taken in reset
  a_reset_ready :
  assert property (@(posedge i_clk) i_rst_n || !(req_ready || rsp_in_ready || dat_in_ready));

endmodule
