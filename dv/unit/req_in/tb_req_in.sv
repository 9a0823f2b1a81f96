// Unit testbench of pvh_req_in: random agents, a tracker pool and a
// response sink around the design, checked cycle by cycle against a model
// of the intake, reservation, grant and credit rules. The model follows the
// pick, and the allocation register must repeat it a cycle later.
module tb_req_in;
  import pvh_pkg::*;

  parameter int unsigned AGENTS = 16;
  parameter int unsigned TRACKERS = 64;

  localparam int unsigned WQ_AMO = 3;
  localparam int unsigned MAX_OUT = 20;  // requests an agent keeps open
  // Grant bound of the design document: once a waiting source has waited
  // AGE_LIMIT cycles, no more than 4 x AGENTS - 1 other grants go in cycles
  // where its class could take one
  localparam int GRANT_PASS_BOUND = 4 * int'(AGENTS) - 1;
  // A waiting I/O or RAS request below its cap is passed by at most this
  // many grants that take shared room, then goes ahead of them
  localparam int INT_PASS_BOUND = int'(INT_PASS_PER_AGENT * AGENTS);
  // At 16 and 64 agents this traffic rarely lets 4 x AGENTS grants pass a
  // waiting internal request, so only the 4-agent runs must reach a due one
  localparam bit DUE_GOALS = (AGENTS <= 4);

  // -----------------------------------------------------------------------
  // Design
  // -----------------------------------------------------------------------
  logic clk;
  logic rst_n;
  cfg_t cfg;

  logic req_valid;
  logic req_ready;
  req_msg_t req;
  logic [AGENTS-1:0] req_crd;
  logic rsp_in_valid;
  agent_t rsp_in_src;
  logic rsp_in_ok;
  logic rsp_in_ready;
  logic [AGENTS-1:0] rsp_in_crd;
  logic dat_in_valid;
  agent_t dat_in_src;
  logic dat_in_ok;
  logic dat_in_ready;
  logic [AGENTS-1:0] dat_in_crd;
  logic io_valid;
  logic io_ready;
  int_req_t io_req;
  trk_t io_trk;
  logic ras_valid;
  logic ras_ready;
  int_req_t ras_req;
  trk_t ras_trk;
  logic pick;
  trk_req_t picked;
  logic alloc_valid;
  trk_req_t alloc;
  trk_t alloc_tracker;
  trk_t alloc_trk;
  logic alloc_avail;
  logic free_valid;
  pool_e free_pool;
  logic free_amo;
  logic rsp_valid;
  logic rsp_ready;
  rsp_msg_t rsp;
  err_evt_t err;
  err_cnt_t err_cnt;

  pvh_req_in #(
    .AGENTS  (AGENTS),
    .TRACKERS(TRACKERS)
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_cfg         (cfg),
    .i_req_valid   (req_valid),
    .o_req_ready   (req_ready),
    .i_req         (req),
    .o_req_crd     (req_crd),
    .i_rsp_in_valid(rsp_in_valid),
    .i_rsp_in_src  (rsp_in_src),
    .o_rsp_in_ok   (rsp_in_ok),
    .o_rsp_in_ready(rsp_in_ready),
    .o_rsp_in_crd  (rsp_in_crd),
    .i_dat_in_valid(dat_in_valid),
    .i_dat_in_src  (dat_in_src),
    .o_dat_in_ok   (dat_in_ok),
    .o_dat_in_ready(dat_in_ready),
    .o_dat_in_crd  (dat_in_crd),
    .i_io_valid    (io_valid),
    .o_io_ready    (io_ready),
    .i_io_req      (io_req),
    .o_io_trk      (io_trk),
    .i_ras_valid   (ras_valid),
    .o_ras_ready   (ras_ready),
    .i_ras_req     (ras_req),
    .o_ras_trk     (ras_trk),
    .o_pick          (pick),
    .i_alloc_trk     (alloc_trk),
    .i_alloc_avail   (alloc_avail),
    .o_alloc_valid   (alloc_valid),
    .o_alloc         (alloc),
    .o_alloc_tracker (alloc_tracker),
    .i_free_valid  (free_valid),
    .i_free_pool   (free_pool),
    .i_free_amo    (free_amo),
    .o_rsp_valid   (rsp_valid),
    .i_rsp_ready   (rsp_ready),
    .o_rsp         (rsp),
    .o_err         (err),
    .o_err_cnt     (err_cnt)
  );

  // The picked request, before the allocation register
  assign picked = dut.pick_req;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // -----------------------------------------------------------------------
  // Bookkeeping
  // -----------------------------------------------------------------------
  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  // Everything seen on the ports in one cycle
  typedef struct {
    bit rst_n;
    bit enable;
    logic [3:0] resv_wb;
    logic [3:0] resv_c1;
    logic [3:0] resv_c2;
    logic [15:0] age_limit;
    // The limits at the port one and two cycles before
    logic [15:0] age_limit_prev;
    logic [15:0] age_limit_prev2;
    bit req_valid;
    req_msg_t req;
    bit req_ready;
    logic [AGENTS-1:0] req_crd;
    bit rsp_in_valid;
    agent_t rsp_in_src;
    bit rsp_in_ok;
    bit rsp_in_ready;
    logic [AGENTS-1:0] rsp_in_crd;
    bit dat_in_valid;
    agent_t dat_in_src;
    bit dat_in_ok;
    bit dat_in_ready;
    logic [AGENTS-1:0] dat_in_crd;
    bit io_valid;
    int_req_t io_req;
    bit io_ready;
    trk_t io_trk;
    bit ras_valid;
    int_req_t ras_req;
    bit ras_ready;
    trk_t ras_trk;
    bit alloc_valid;
    trk_req_t alloc;
    trk_t alloc_trk;
    bit alloc_avail;
    bit free_valid;
    pool_e free_pool;
    bit free_amo;
    bit rsp_valid;
    bit rsp_ready;
    rsp_msg_t rsp;
    bit retry_taken;
    agent_t retry_src;
    bit grant_taken;
    logic [3:0] grant_sel;
    err_evt_t err;
    err_cnt_t err_cnt;
  } rec_t;

  rec_t cur;
  rec_t prev;
  bit   have_prev = 0;

  // -----------------------------------------------------------------------
  // Model of the intake
  // -----------------------------------------------------------------------
  typedef struct {
    int src;
    longint start;
    int ahead;   // entries waiting in any queue when it was pushed
    int passed;  // grants to others after its limit, its class with room
  } waiter_t;

  localparam int RSP_Q_DEPTH = 2;

  req_msg_t m_queue[AGENTS][$];
  rsp_msg_t m_rsp_q[$];
  int m_used[6];
  int m_pend[3];
  int m_pend_amo;
  // Grants each source holds, by kind (classes, then atomics)
  int m_open[AGENTS][4];
  int m_amo_used;
  int m_retry[AGENTS][3];
  int m_amo_retry[AGENTS];
  waiter_t m_wait[4][$];
  int m_held[3][AGENTS];  // REQ, RSP in, DATA in
  int m_owed[3][AGENTS];
  int m_owed_age[3][AGENTS];
  bit m_en = 0;
  // Grants that passed the waiting I/O and RAS requests, as the rule counts
  // them and as the bound counts them
  int m_io_pass = 0;
  int m_ras_pass = 0;
  int m_io_shared = 0;
  int m_ras_shared = 0;
  int exp_err = 0;
  int obs_err = 0;
  int obs_err_cnt = 0;

  // Coverage
  int n_alloc = 0;
  int n_retry = 0;
  int n_retry_amo = 0;
  int n_grant[4];
  int n_grant_aged = 0;
  int n_age_first = 0;
  int n_age_second = 0;
  int n_wb_wait = 0;
  int n_wb_over_grant = 0;
  int n_io = 0;
  int n_ras = 0;
  int n_io_hint = 0;
  int n_io_due = 0;
  int n_ras_due = 0;
  int n_int_passed_max = 0;
  int n_ras_hint = 0;
  int n_amo_cap = 0;
  int n_granted_alloc = 0;
  int n_nocrd[3] = '{0, 0, 0};
  // Frees against the decisions of the same cycle
  int n_free_retry = 0;
  int n_free_grant = 0;
  int n_free_pick = 0;
  int n_free_grant_pick = 0;
  int n_free_b2b_full = 0;
  int n_grant_pick = 0;
  // Grant bound
  int n_passed_max = 0;
  int n_wait_full = 0;
  longint n_grant_wait_max = 0;

  function automatic void model_reset();
    for (int s = 0; s < AGENTS; s++) begin
      m_queue[s].delete();
      for (int c = 0; c < 3; c++) begin
        m_retry[s][c] = 0;
      end
      m_amo_retry[s] = 0;
      m_held[0][s]   = 0;
      m_owed[0][s]   = REQ_CREDITS;
      m_held[1][s]   = 0;
      m_owed[1][s]   = RSP_IN_CREDITS;
      m_held[2][s]   = 0;
      m_owed[2][s]   = DAT_IN_CREDITS;
      for (int k = 0; k < 3; k++) begin
        m_owed_age[k][s] = 0;
      end
    end
    for (int p = 0; p < 6; p++) begin
      m_used[p] = 0;
    end
    for (int c = 0; c < 3; c++) begin
      m_pend[c] = 0;
    end
    m_pend_amo = 0;
    for (int s = 0; s < AGENTS; s++) begin
      for (int k = 0; k < 4; k++) begin
        m_open[s][k] = 0;
      end
    end
    m_amo_used = 0;
    for (int q = 0; q < 4; q++) begin
      m_wait[q].delete();
    end
    m_rsp_q.delete();
    m_io_pass = 0;
    m_ras_pass = 0;
    m_io_shared = 0;
    m_ras_shared = 0;
  endfunction

  // A source joins the back of a wait queue behind every entry waiting now
  function automatic void wait_push(int q, int s, longint t);
    int ahead;
    ahead = 0;
    for (int k = 0; k < 4; k++) ahead += m_wait[k].size();
    m_wait[q].push_back('{src: s, start: t, ahead: ahead, passed: 0});
    if (m_wait[q].size() == AGENTS) n_wait_full++;
    if (m_wait[q].size() > AGENTS) fail($sformatf("wait queue %0d holds %0d sources", q, m_wait[q].size()));
  endfunction

  // Every grant of a cycle in which a waiting source's class could take
  // one passes that source, once it has waited the age limit, unless it
  // is the one granted
  function automatic void count_passes(bit cand[4], int gsel, longint t, logic [15:0] limit);
    for (int q = 0; q < 4; q++) begin
      if (cand[q]) begin
        foreach (m_wait[q][i]) begin
          if (!(q == gsel && i == 0) && (t - m_wait[q][i].start) >= longint'(limit)) begin
            m_wait[q][i].passed++;
            if (m_wait[q][i].passed > n_passed_max) n_passed_max = m_wait[q][i].passed;
            if (m_wait[q][i].passed > m_wait[q][i].ahead ||
                m_wait[q][i].passed > GRANT_PASS_BOUND) begin
              fail($sformatf(
                   "source %0d in wait queue %0d passed by %0d grants with %0d ahead of it, bound %0d",
                   m_wait[q][i].src,
                   q,
                   m_wait[q][i].passed,
                   m_wait[q][i].ahead,
                   GRANT_PASS_BOUND
                   ));
            end
          end
        end
      end
    end
  endfunction

  function automatic int pool_of_class(int cls);
    return (cls == 1) ? int'(POOL_C1) : (cls == 2) ? int'(POOL_C2) : int'(POOL_C0);
  endfunction

  // A resend marked granted from a source without a grant of its kind,
  // decided while another source holds one
  int n_false_grant[2] = '{0, 0};

  function automatic void note_false_grant(int s, int kind);
    for (int o = 0; o < AGENTS; o++) begin
      if (o != s && m_open[o][kind] > 0) begin
        n_false_grant[kind == 3 ? 1 : 0]++;
        return;
      end
    end
  endfunction

  function automatic int max0(int v);
    return (v > 0) ? v : 0;
  endfunction

  // Room of each pool: free trackers less the other pools' unmet
  // reservations
  function automatic void rooms(rec_t r, output int room[6], output int short_of[6]);
    int free_cnt;
    int total_short;
    free_cnt = int'(TRACKERS) - m_pend_amo;
    for (int p = 0; p < 6; p++) begin
      free_cnt -= m_used[p];
      short_of[p] = 0;
    end
    for (int c = 0; c < 3; c++) begin
      free_cnt -= m_pend[c];
    end
    short_of[POOL_C1] = max0(int'(r.resv_c1) - m_used[POOL_C1] - m_pend[1]);
    short_of[POOL_C2] = max0(int'(r.resv_c2) - m_used[POOL_C2] - m_pend[2]);
    short_of[POOL_WB] = max0(int'(r.resv_wb) - m_used[POOL_WB]);
    total_short = short_of[POOL_C1] + short_of[POOL_C2] + short_of[POOL_WB];
    for (int p = 0; p < 6; p++) begin
      room[p] = free_cnt - total_short + short_of[p];
    end
  endfunction

  function automatic bit is_wb(req_op_e op);
    return (op == REQ_PUTX) || (op == REQ_EJECT);
  endfunction

  function automatic int class_of(qos_t qos);
    return (qos == 2'd3) ? 2 : int'(qos);
  endfunction

  function automatic void credit_check(int k, int s, bit pulse, bit en);
    if (pulse) begin
      if (m_owed[k][s] <= 0) begin
        fail($sformatf("credit pulse channel %0d source %0d with nothing owed", k, s));
      end
      m_owed[k][s]--;
      m_held[k][s]++;
      m_owed_age[k][s] = 0;
    end else if (m_owed[k][s] > 0 && en) begin
      m_owed_age[k][s]++;
      if (m_owed_age[k][s] > 3) begin
        fail($sformatf("credit owed to source %0d on channel %0d not returned", s, k));
        m_owed_age[k][s] = 0;
      end
    end
  endfunction

  // One cycle of the model, on what the ports show in cycle t. Which of the
  // eligible heads goes is free, so for a RETRY we take the source from the
  // unit's arbiter, and the message itself must then leave the response
  // queue as the model built it.
  // Grant choice with a given age limit: past the limit the oldest head
  // wins with the classes breaking ties, else the highest class, atomics last
  function automatic int grant_choice(bit cand[4], longint t, logic [15:0] limit, output bit aged);
    int gsel;
    longint best_age;
    gsel = -1;
    best_age = -1;
    foreach (cand[q]) begin
      int qq;
      qq = (q == 0) ? 2 : (q == 1) ? 1 : (q == 2) ? 0 : 3;
      if (cand[qq]) begin
        longint age;
        age = t - m_wait[qq][0].start;
        if (age >= longint'(limit) && age > best_age) begin
          best_age = age;
          gsel = qq;
        end
      end
    end
    aged = (gsel >= 0);
    if (gsel < 0) begin
      if (cand[2]) gsel = 2;
      else if (cand[1]) gsel = 1;
      else if (cand[0]) gsel = 0;
      else if (cand[3]) gsel = 3;
    end
    return gsel;
  endfunction

  function automatic void model_step(rec_t r, longint t);
    int room[6];
    int short_of[6];
    int room_after[6];
    bit cand[4];
    bit any_cand;
    int gsel;
    bit grant_exp;
    bit rsp_free;
    bit any_wb;
    bit hd_valid[AGENTS];
    bit hd_wb[AGENTS];
    bit hd_amo[AGENTS];
    bit hd_grant_ok[AGENTS];
    bit hd_new_ok[AGENTS];
    bit hd_alloc_ok[AGENTS];
    bit hd_retry_ok[AGENTS];
    bit wb_elig[AGENTS];
    int hd_cls[AGENTS];
    bit io_ok;
    bit ras_ok;
    bit any_elig;
    bit obs_retry;
    int processed;
    int amo_claims;
    bit en;
    bit aged;
    bit io_due;
    bit ras_due;
    bit int_hold;
    bit grant_shared;

    if (r.err.valid) begin
      obs_err++;
      if (r.err.kind != ERR_PROTOCOL) begin
        fail("error event of a kind other than protocol");
      end
    end
    for (int k = 0; k < ERR_TYPES; k++) begin
      if (k == int'(ERR_PROTOCOL)) obs_err_cnt += int'(r.err_cnt[k]);
      else if (r.err_cnt[k] != '0) fail("error count of a kind other than protocol");
    end

    if (!r.rst_n) begin
      if (r.req_ready || r.rsp_in_ready || r.dat_in_ready) begin
        fail("inbound ready in reset");
      end
      model_reset();
      m_en = 0;
      return;
    end
    en   = m_en;
    m_en = r.enable;

    if (r.req_ready != en || r.rsp_in_ready != en || r.dat_in_ready != en) begin
      fail($sformatf("inbound ready %0d, enable %0d", r.req_ready, en));
    end

    // Response queue: room before this cycle's send, then the port
    rsp_free = m_rsp_q.size() < RSP_Q_DEPTH;
    if (r.rsp_valid != (m_rsp_q.size() > 0)) begin
      fail($sformatf("RSP out valid %0d with %0d responses due", r.rsp_valid, m_rsp_q.size()));
    end else if (r.rsp_valid) begin
      rsp_msg_t e;
      e = m_rsp_q[0];
      if (r.rsp.op != e.op || r.rsp.dst != e.dst || r.rsp.qos != e.qos || r.rsp.amo != e.amo ||
          (e.op == RSP_RETRY && r.rsp.txn != e.txn)) begin
        fail($sformatf(
             "RSP out op %0d to %0d class %0d amo %0d txn %0d, expected op %0d to %0d class %0d amo %0d txn %0d",
             r.rsp.op,
             r.rsp.dst,
             r.rsp.qos,
             r.rsp.amo,
             r.rsp.txn,
             e.op,
             e.dst,
             e.qos,
             e.amo,
             e.txn
             ));
      end
      if (r.rsp_ready) begin
        void'(m_rsp_q.pop_front());
      end
    end

    // Pool rooms and the grant the rules call for
    rooms(r, room, short_of);

    // Bound of a waiting I/O or RAS request below its cap, on the grants
    // the unit made. A class 1 or 2 grant that its own reservation covers
    // leaves the shared room as it was and does not count.
    grant_shared = r.grant_taken && !((r.grant_sel[1] && short_of[POOL_C1] > 0) ||
                                      (r.grant_sel[2] && short_of[POOL_C2] > 0));
    if (!r.io_valid || r.io_ready) m_io_shared = 0;
    else if (grant_shared && m_used[POOL_IO] < IO_TRK_CAP) m_io_shared++;
    if (!r.ras_valid || r.ras_ready) m_ras_shared = 0;
    else if (grant_shared && m_used[POOL_RAS] < RAS_TRK_CAP) m_ras_shared++;
    if (m_io_shared > n_int_passed_max) n_int_passed_max = m_io_shared;
    if (m_ras_shared > n_int_passed_max) n_int_passed_max = m_ras_shared;
    if (m_io_shared > INT_PASS_BOUND || m_ras_shared > INT_PASS_BOUND) begin
      fail($sformatf("waiting %s request passed by %0d grants, bound %0d",
                     (m_io_shared > INT_PASS_BOUND) ? "I/O" : "RAS",
                     (m_io_shared > INT_PASS_BOUND) ? m_io_shared : m_ras_shared,
                     INT_PASS_BOUND));
      m_io_shared = 0;
      m_ras_shared = 0;
    end
    amo_claims = m_amo_used + m_pend_amo;
    // A due I/O or RAS request below its cap stops the grants that would
    // take shared room
    io_due = (m_io_pass >= INT_PASS_BOUND);
    ras_due = (m_ras_pass >= INT_PASS_BOUND);
    int_hold = (io_due && m_used[POOL_IO] < IO_TRK_CAP) ||
        (ras_due && m_used[POOL_RAS] < RAS_TRK_CAP);
    cand[0] = (m_wait[0].size() > 0) && room[POOL_C0] >= 1 && !int_hold;
    cand[1] = (m_wait[1].size() > 0) && room[POOL_C1] >= 1 &&
        (!int_hold || short_of[POOL_C1] > 0);
    cand[2] = (m_wait[2].size() > 0) && room[POOL_C2] >= 1 &&
        (!int_hold || short_of[POOL_C2] > 0);
    cand[3] = (m_wait[3].size() > 0) && room[POOL_C0] >= 1 && amo_claims < AMO_CAP && !int_hold;
    any_cand = cand[0] || cand[1] || cand[2] || cand[3];
    // A write of the age limit takes effect one cycle late, so the choice
    // of this cycle compares the ages with the limit of the cycle before
    gsel = grant_choice(cand, t, r.age_limit_prev, aged);

    any_wb = 0;
    for (int s = 0; s < AGENTS; s++) begin
      hd_valid[s] = en && (m_queue[s].size() > 0);
      hd_wb[s] = 0;
      hd_amo[s] = 0;
      hd_cls[s] = 0;
      hd_grant_ok[s] = 0;
      wb_elig[s] = 0;
      if (hd_valid[s]) begin
        req_msg_t h;
        h = m_queue[s][0];
        hd_wb[s] = is_wb(h.op);
        hd_amo[s] = (h.op == REQ_ATOMIC);
        hd_cls[s] = class_of(h.qos);
        hd_grant_ok[s] = h.granted && !hd_wb[s] && (m_open[s][hd_amo[s] ? 3 : hd_cls[s]] > 0);
        wb_elig[s] = hd_wb[s] && room[POOL_WB] >= 1 && r.alloc_avail;
        if (hd_wb[s] && !wb_elig[s]) begin
          n_wb_wait++;
        end
      end
      any_wb |= wb_elig[s];
    end
    grant_exp = any_cand && !any_wb && rsp_free && en;

    // Grants in the two cycles after a new limit where the limits differ
    if (grant_exp && r.age_limit != r.age_limit_prev) begin
      bit aged_new;
      bit crossing;
      crossing = 0;
      foreach (cand[q]) begin
        if (cand[q] && (t - m_wait[q][0].start) == longint'(r.age_limit) &&
            r.age_limit < r.age_limit_prev) begin
          crossing = 1;
        end
      end
      if (crossing && grant_choice(cand, t, r.age_limit, aged_new) != gsel) n_age_first++;
    end
    if (grant_exp && r.age_limit == r.age_limit_prev && r.age_limit_prev != r.age_limit_prev2) begin
      bit aged_old;
      if (grant_choice(cand, t, r.age_limit_prev2, aged_old) != gsel) n_age_second++;
    end
    if (any_cand && any_wb && rsp_free && en) begin
      n_wb_over_grant++;
    end

    // Room left to a new request once this cycle's grant has claimed
    for (int p = 0; p < 6; p++) begin
      bit dec;
      dec = grant_exp;
      if (grant_exp && (gsel == 1 || gsel == 2) && pool_of_class(
              gsel
          ) != p && short_of[pool_of_class(
              gsel
          )] > 0) begin
        dec = 0;
      end
      room_after[p] = room[p] - int'(dec);
    end

    any_elig = 0;
    for (int s = 0; s < AGENTS; s++) begin
      hd_new_ok[s] = room_after[pool_of_class(hd_cls[s])] >= 1 &&
          (!hd_amo[s] || (amo_claims + int'(grant_exp && gsel == 3)) < AMO_CAP);
      hd_alloc_ok[s] = hd_valid[s] && r.alloc_avail &&
          (hd_wb[s] ? (room[POOL_WB] >= 1) : (hd_grant_ok[s] || hd_new_ok[s]));
      hd_retry_ok[s] = hd_valid[s] && !hd_wb[s] && !hd_grant_ok[s] && !hd_new_ok[s] &&
          rsp_free && !grant_exp;
      any_elig |= any_wb ? wb_elig[s] : (hd_alloc_ok[s] || hd_retry_ok[s]);
    end
    io_ok = r.io_valid && r.alloc_avail && room_after[POOL_IO] >= 1 && m_used[POOL_IO] < IO_TRK_CAP;
    ras_ok = r.ras_valid && r.alloc_avail && room_after[POOL_RAS] >= 1 &&
        m_used[POOL_RAS] < RAS_TRK_CAP;
    if (!any_wb) begin
      any_elig |= io_ok || ras_ok;
    end

    // What the design did
    obs_retry = r.retry_taken;
    if (obs_retry && grant_exp) begin
      fail("RETRY and CRD_GRANT in one cycle");
    end

    processed = int'(r.alloc_valid) + int'(obs_retry);
    if (processed > 1) begin
      fail("two requests taken in one cycle");
    end
    if (any_elig && processed == 0) begin
      fail("a request could go but none was taken");
    end
    if (!any_elig && processed != 0) begin
      fail("a request was taken that could not go");
    end
    if ((r.io_ready && !r.alloc_valid) || (r.ras_ready && !r.alloc_valid)) begin
      fail("internal request accepted without allocation");
    end
    // A due internal request that can go goes ahead of the heads, I/O first
    if (!any_wb && io_due && io_ok && !r.io_ready) begin
      fail("due I/O request not taken");
    end
    if (!any_wb && ras_due && ras_ok && !r.io_ready && !r.ras_ready) begin
      fail("due RAS request not taken");
    end
    if (io_due && r.io_ready) n_io_due++;
    if (ras_due && r.ras_ready) n_ras_due++;

    // Allocation
    if (r.alloc_valid) begin
      n_alloc++;
      if (r.io_ready || r.ras_ready) begin
        int_req_t ir;
        ir = r.io_ready ? r.io_req : r.ras_req;
        if (r.io_ready && r.ras_ready) begin
          fail("both internal sources taken");
        end
        if (r.io_ready ? !io_ok : !ras_ok) begin
          fail("internal request allocated without room");
        end
        if (any_wb) begin
          fail("internal request ahead of a write-back");
        end
        if (r.alloc.op != ir.op || r.alloc.addr != ir.addr || r.alloc.txn != ir.tag ||
            r.alloc.pool != (r.io_ready ? POOL_IO : POOL_RAS)) begin
          fail("internal allocation fields");
        end
        // The stash hint comes from the I/O port alone
        if (r.alloc.hint != (r.io_ready ? ir.hint : stash_hint_t'('0))) begin
          fail($sformatf("internal allocation hint %0h", r.alloc.hint));
        end
        if (r.io_ready && ir.hint.stash) n_io_hint++;
        if (r.ras_ready && ir.hint != '0) n_ras_hint++;
        if ((r.io_ready && r.io_trk != r.alloc_trk) || (r.ras_ready && r.ras_trk != r.alloc_trk)) begin
          fail("internal tracker id");
        end
        m_used[r.io_ready?POOL_IO : POOL_RAS]++;
        if (r.io_ready) n_io++;
        else n_ras++;
      end else begin
        int s;
        req_msg_t h;
        pool_e pool;
        s = int'(r.alloc.src);
        if (s >= AGENTS || !hd_valid[s]) begin
          fail($sformatf("allocation for source %0d with nothing queued", s));
        end else begin
          h = m_queue[s][0];
          if (!hd_alloc_ok[s]) begin
            fail($sformatf("source %0d allocated against the rules", s));
          end
          if (any_wb && !hd_wb[s]) begin
            fail("allocation ahead of a write-back");
          end
          pool = hd_wb[s] ? POOL_WB : pool_e'(pool_of_class(hd_cls[s]));
          if (r.alloc.op != trk_op_e'({1'b0, h.op}) || r.alloc.txn != h.txn ||
              r.alloc.addr != h.addr || r.alloc.amo != h.amo || r.alloc.dword != h.dword ||
              r.alloc.pool != pool || int'(r.alloc.qos) != hd_cls[s] || r.alloc.hint != '0) begin
            fail($sformatf("allocation fields of source %0d", s));
          end
          m_queue[s].pop_front();
          m_owed[0][s]++;
          m_used[pool]++;
          if (hd_amo[s]) begin
            m_amo_used++;
          end
          if (hd_grant_ok[s]) begin
            n_granted_alloc++;
            m_open[s][hd_amo[s] ? 3 : hd_cls[s]]--;
            if (hd_amo[s]) m_pend_amo--;
            else m_pend[hd_cls[s]]--;
          end else if (h.granted && !hd_wb[s]) begin
            exp_err++;
            note_false_grant(s, hd_amo[s] ? 3 : hd_cls[s]);
          end
        end
      end
    end

    // Retry
    if (obs_retry) begin
      int s;
      s = int'(r.retry_src);
      if (s >= AGENTS || !hd_retry_ok[s]) begin
        fail($sformatf("retry of source %0d against the rules", s));
      end else begin
        req_msg_t h;
        h = m_queue[s][0];
        m_rsp_q.push_back('{
                          op: RSP_RETRY,
                          dst: agent_t'(s),
                          txn: h.txn,
                          qos: qos_t'(hd_cls[s]),
                          amo: hd_amo[s],
                          default: '0
                          });
        n_retry++;
        if (hd_amo[s]) begin
          n_retry_amo++;
          if (amo_claims >= AMO_CAP) begin
            n_amo_cap++;
          end
        end
        if (h.granted) begin
          exp_err++;
          note_false_grant(s, hd_amo[s] ? 3 : hd_cls[s]);
        end
        m_queue[s].pop_front();
        m_owed[0][s]++;
        if (hd_amo[s]) begin
          if (m_amo_retry[s] == 0) wait_push(WQ_AMO, s, t);
          m_amo_retry[s]++;
        end else begin
          if (m_retry[s][hd_cls[s]] == 0) wait_push(hd_cls[s], s, t);
          m_retry[s][hd_cls[s]]++;
        end
      end
    end

    // Grants that pass the waiting internal requests, as the rule counts
    // them
    if (!r.io_valid || r.io_ready) m_io_pass = 0;
    else if (grant_exp && m_io_pass < INT_PASS_BOUND) m_io_pass++;
    if (!r.ras_valid || r.ras_ready) m_ras_pass = 0;
    else if (grant_exp && m_ras_pass < INT_PASS_BOUND) m_ras_pass++;

    // Grant
    if (grant_exp) begin
      waiter_t w;
      count_passes(cand, gsel, t, r.age_limit_prev);
      w = m_wait[gsel].pop_front();
      if (t - w.start > n_grant_wait_max) n_grant_wait_max = t - w.start;
      m_rsp_q.push_back('{
                        op: RSP_CRD_GRANT,
                        dst: agent_t'(w.src),
                        qos: (gsel == 3) ? 2'd0 : qos_t'(gsel),
                        amo: (gsel == 3),
                        default: '0
                        });
      n_grant[gsel]++;
      if (aged) n_grant_aged++;
      if (gsel == 3) begin
        m_amo_retry[w.src]--;
        m_pend_amo++;
        m_open[w.src][3]++;
        if (m_amo_retry[w.src] > 0) wait_push(3, w.src, t);
      end else begin
        m_retry[w.src][gsel]--;
        m_pend[gsel]++;
        m_open[w.src][gsel]++;
        if (m_retry[w.src][gsel] > 0) wait_push(gsel, w.src, t);
      end
    end

    // Arrivals
    if (r.req_valid && r.req_ready) begin
      int s;
      s = int'(r.req.src);
      if (s < AGENTS && m_held[0][s] > 0) begin
        m_held[0][s]--;
        m_queue[s].push_back(r.req);
        if (m_queue[s].size() > REQ_CREDITS) fail("queue overflow");
      end else begin
        exp_err++;
        n_nocrd[0]++;
      end
    end
    if (r.rsp_in_valid) begin
      int s;
      bit ok;
      s  = int'(r.rsp_in_src);
      ok = s < AGENTS && m_held[1][s] > 0;
      if (r.rsp_in_ok != ok) fail($sformatf("RSP in ok %0d for source %0d", r.rsp_in_ok, s));
      if (r.rsp_in_ready) begin
        if (ok) begin
          m_held[1][s]--;
          m_owed[1][s]++;
        end else begin
          exp_err++;
          n_nocrd[1]++;
        end
      end
    end
    if (r.dat_in_valid) begin
      int s;
      bit ok;
      s  = int'(r.dat_in_src);
      ok = s < AGENTS && m_held[2][s] > 0;
      if (r.dat_in_ok != ok) fail($sformatf("DATA in ok %0d for source %0d", r.dat_in_ok, s));
      if (r.dat_in_ready) begin
        if (ok) begin
          m_held[2][s]--;
          m_owed[2][s]++;
        end else begin
          exp_err++;
          n_nocrd[2]++;
        end
      end
    end

    // Credit pulses
    for (int s = 0; s < AGENTS; s++) begin
      credit_check(0, s, r.req_crd[s], en);
      credit_check(1, s, r.rsp_in_crd[s], en);
      credit_check(2, s, r.dat_in_crd[s], en);
    end

    // Completions
    if (r.free_valid) begin
      if (m_used[r.free_pool] <= 0) fail("free of an empty pool");
      m_used[r.free_pool]--;
      if (r.free_amo) m_amo_used--;
    end

    // Invariants of the rules
    if (m_amo_used + m_pend_amo > AMO_CAP) fail("atomics above their cap");
    if (m_used[POOL_IO] > IO_TRK_CAP || m_used[POOL_RAS] > RAS_TRK_CAP) fail("internal cap");
  endfunction

  // -----------------------------------------------------------------------
  // Agents
  // -----------------------------------------------------------------------
  typedef enum int {
    RQ_SEND,     // waiting to be sent (new or granted resend)
    RQ_HOME,     // in the home's queue
    RQ_RETRIED,  // retried, waiting for a grant
    RQ_DONE
  } rq_state_e;

  typedef struct {
    req_msg_t  msg;
    rq_state_e state;
  } agent_req_t;

  agent_req_t a_req[AGENTS][$];
  int a_req_crd[AGENTS];
  int a_rsp_crd[AGENTS];
  int a_dat_crd[AGENTS];
  int a_next_txn[AGENTS];
  int a_sent = 0;
  int a_done = 0;
  bit gen_on = 1;
  int load_pct = 60;

  // Tracker pool
  typedef struct {
    bit     busy;
    longint due;
    pool_e  pool;
    bit     amo;
  } trk_slot_t;

  trk_slot_t pool_trk[TRACKERS];
  int hold_short = 1;

  // Inputs driven this cycle
  bit rst_n_want = 0;
  bit enable_want = 0;
  int since_enable = 100;
  bit first_out_of_reset = 0;
  bit io_pending = 0;
  bit ras_pending = 0;
  int_req_t io_hold;
  int_req_t ras_hold;
  int free_pick = -1;
  int err_phase = 0;
  logic [15:0] age_limit_base = '0;
  logic [15:0] age_limit_want = '0;
  int age_limit_hold = 0;

  // One agent at a time holds back the resend of a grant it got, while
  // another agent sends a request of that kind marked granted with no grant
  // of its own. The hold ends once that request has its answer.
  localparam int FALSE_GRANT_PCT = 20;
  localparam longint FALSE_GRANT_HOLD_MAX = 3000;
  int fg_holder = -1;
  int fg_txn = 0;
  int fg_src = 0;
  int fg_false_txn = 0;
  longint fg_until = 0;

  function automatic bit fg_held(int s, agent_req_t e);
    return s == fg_holder && e.state == RQ_SEND && int'(e.msg.txn) == fg_txn;
  endfunction

  function automatic void fg_start(int holder, int txn, int kind);
    int o;
    int false_txn;
    req_msg_t m;
    int first;
    int fallback;
    if (fg_holder >= 0 || !gen_on || $urandom_range(99) >= FALSE_GRANT_PCT) return;
    // Another source with no grant of that kind, preferably one with no
    // request of that kind retried or queued, whose own grant could come
    // first. With the operand store saturated every source may have atomics
    // retried, and then any source without a grant is taken.
    first = $urandom_range(AGENTS - 1);
    o = -1;
    fallback = -1;
    for (int k = 0; k < AGENTS && o < 0; k++) begin
      int c;
      bit busy;
      c = (first + k) % AGENTS;
      if (c != holder && m_open[c][kind] == 0) begin
        busy = (kind == 3) ? (m_amo_retry[c] > 0) : (m_retry[c][kind] > 0);
        foreach (a_req[c][i]) begin
          if ((a_req[c][i].state == RQ_RETRIED || a_req[c][i].state == RQ_HOME) &&
              ((kind == 3) ? (a_req[c][i].msg.op == REQ_ATOMIC) :
               (a_req[c][i].msg.op != REQ_ATOMIC && class_of(a_req[c][i].msg.qos) == kind))) begin
            busy = 1;
          end
        end
        if (!busy) o = c;
        else if (fallback < 0) fallback = c;
      end
    end
    if (o < 0) o = fallback;
    if (o < 0) return;
    false_txn = a_next_txn[o];
    while (txn_busy(o, false_txn)) false_txn = (false_txn + 1) % 256;
    a_next_txn[o] = (false_txn + 1) % 256;
    m = '0;
    m.op = (kind == 3) ? REQ_ATOMIC : REQ_GETS;
    m.src = agent_t'(o);
    m.txn = txn_t'(false_txn);
    m.addr = line_addr_t'({$urandom(), $urandom()});
    m.qos = qos_t'((kind == 3) ? $urandom_range(2) : kind);
    m.granted = 1;
    m.amo = amo_op_e'($urandom_range(6));
    a_req[o].push_back('{msg: m, state: RQ_SEND});
    fg_holder = holder;
    fg_txn = txn;
    fg_src = o;
    fg_false_txn = false_txn;
    fg_until = cycle + FALSE_GRANT_HOLD_MAX;
  endfunction

  // The hold ends when the false request has left the home's queue
  function automatic void fg_check();
    bit waiting;
    if (fg_holder < 0) return;
    waiting = 0;
    foreach (a_req[fg_src][i]) begin
      if (int'(a_req[fg_src][i].msg.txn) == fg_false_txn &&
          (a_req[fg_src][i].state == RQ_SEND || a_req[fg_src][i].state == RQ_HOME)) begin
        waiting = 1;
      end
    end
    if (!waiting || cycle > fg_until) fg_holder = -1;
  endfunction

  function automatic void agents_reset();
    fg_holder = -1;
    for (int s = 0; s < AGENTS; s++) begin
      a_req[s].delete();
      a_req_crd[s] = 0;
      a_rsp_crd[s] = 0;
      a_dat_crd[s] = 0;
    end
    for (int i = 0; i < TRACKERS; i++) begin
      pool_trk[i].busy = 0;
    end
    io_pending  = 0;
    ras_pending = 0;
  endfunction

  function automatic int open_count(int s);
    int n;
    n = 0;
    foreach (a_req[s][i]) begin
      if (a_req[s][i].state != RQ_DONE) n++;
    end
    return n;
  endfunction

  function automatic bit txn_busy(int s, int txn);
    foreach (a_req[s][i]) begin
      if (a_req[s][i].state != RQ_DONE && int'(a_req[s][i].msg.txn) == txn) return 1;
    end
    return 0;
  endfunction

  function automatic void new_request(int s);
    req_msg_t m;
    int draw;
    int txn;
    txn = a_next_txn[s];
    while (txn_busy(s, txn)) txn = (txn + 1) % 256;
    a_next_txn[s] = (txn + 1) % 256;
    draw = $urandom_range(99);
    m.op = (draw < 45) ? req_op_e'($urandom_range(3)) : (draw < 70) ?
        ((draw < 60) ? REQ_PUTX : REQ_EJECT) : REQ_ATOMIC;
    m.src = agent_t'(s);
    m.txn = txn_t'(txn);
    m.addr = line_addr_t'({$urandom(), $urandom()});
    m.qos = qos_t'((s % 4 == 3) ? $urandom_range(2) : (s % 3));
    m.granted = 0;
    m.amo = amo_op_e'($urandom_range(6));
    m.dword = dword_idx_t'($urandom_range(7));
    a_req[s].push_back('{msg: m, state: RQ_SEND});
  endfunction

  // Drive the inputs of one cycle from the agents' and the pool's state
  task automatic drive();
    req_valid = 0;
    req = '0;
    rsp_in_valid = 0;
    rsp_in_src = '0;
    dat_in_valid = 0;
    dat_in_src = '0;
    io_valid = 0;
    ras_valid = 0;
    free_valid = 0;
    free_pool = POOL_C0;
    free_amo = 0;
    alloc_avail = 0;
    alloc_trk = '0;
    rsp_ready = ($urandom_range(99) < 75);
    if (!rst_n) return;

    // One REQ on the shared channel, resends first
    begin
      int start;
      start = $urandom_range(AGENTS - 1);
      for (int k = 0; k < AGENTS && !req_valid; k++) begin
        int s;
        s = (start + k) % AGENTS;
        if (a_req_crd[s] > 0) begin
          foreach (a_req[s][i]) begin
            if (!req_valid && a_req[s][i].state == RQ_SEND && !fg_held(s, a_req[s][i]) &&
                (a_req[s][i].msg.granted || $urandom_range(
                    99
                ) < load_pct)) begin
              req_valid = 1;
              req = a_req[s][i].msg;
            end
          end
          if (!req_valid && gen_on && open_count(
                  s
              ) < MAX_OUT && $urandom_range(
                  99
              ) < load_pct / 4) begin
            new_request(s);
          end
        end
      end
      // A transfer without a credit, on purpose
      if (!req_valid && err_phase > 0 && $urandom_range(99) < 2) begin
        int s;
        s = $urandom_range(AGENTS - 1);
        if (a_req_crd[s] == 0) begin
          req_valid = 1;
          req = '0;
          req.src = agent_t'(s);
          req.op = REQ_GETS;
          req.txn = 8'hEE;
        end
      end
    end

    // RSP in and DATA in traffic. Right after enable nobody holds a credit
    // yet, which is where transfers without one are sent on purpose.
    begin
      int s;
      bit force_bad;
      force_bad = since_enable < 3;
      s = $urandom_range(AGENTS - 1);
      if (a_rsp_crd[s] > 0 && gen_on && $urandom_range(99) < 50) begin
        rsp_in_valid = 1;
        rsp_in_src   = agent_t'(s);
      end else if (a_rsp_crd[s] == 0 && (force_bad || (err_phase > 0 && $urandom_range(
              99
          ) < 3))) begin
        rsp_in_valid = 1;
        rsp_in_src   = agent_t'(s);
      end
      s = $urandom_range(AGENTS - 1);
      if (a_dat_crd[s] > 0 && gen_on && $urandom_range(99) < 50) begin
        dat_in_valid = 1;
        dat_in_src   = agent_t'(s);
      end else if (a_dat_crd[s] == 0 && (force_bad || (err_phase > 0 && $urandom_range(
              99
          ) < 3))) begin
        dat_in_valid = 1;
        dat_in_src   = agent_t'(s);
      end
      if (force_bad && !req_valid && a_req_crd[s] == 0) begin
        req_valid = 1;
        req = '0;
        req.src = agent_t'(s);
        req.op = REQ_GETS;
        req.txn = 8'hEE;
      end
    end

    // Internal sources hold their request until taken. Neither raises one
    // in the first cycle after reset, because the I/O unit and the
    // maintenance engine drive their valids from registers that reset low
    // and the intake's room flags are only formed in that cycle.
    if (!io_pending && gen_on && $urandom_range(99) < 4 && !first_out_of_reset) begin
      io_pending   = 1;
      io_hold.op   = trk_op_e'(4'(OP_IO_READ) + 4'($urandom_range(2)));
      io_hold.addr = line_addr_t'({$urandom(), $urandom()});
      io_hold.tag  = txn_t'($urandom_range(255));
      io_hold.hint = stash_hint_t'($urandom);
    end
    if (!ras_pending && gen_on && $urandom_range(99) < 2 && !first_out_of_reset) begin
      ras_pending   = 1;
      ras_hold.op   = trk_op_e'(4'(OP_FLUSH) + 4'($urandom_range(2)));
      ras_hold.addr = line_addr_t'({$urandom(), $urandom()});
      ras_hold.tag  = txn_t'($urandom_range(255));
      // Noise that the intake must not pass on
      ras_hold.hint = stash_hint_t'($urandom);
    end
    io_valid = io_pending;
    io_req = io_hold;
    ras_valid = ras_pending;
    ras_req = ras_hold;

    // Tracker pool: a free id whenever one is free, as the trackers' free
    // list offers it
    begin
      int start;
      start = $urandom_range(TRACKERS - 1);
      for (int k = 0; k < TRACKERS; k++) begin
        int i;
        i = (start + k) % TRACKERS;
        if (!pool_trk[i].busy && !alloc_avail) begin
          alloc_avail = 1;
          alloc_trk   = trk_t'(i);
        end
      end
      // One completion a cycle
      free_pick = -1;
      start = $urandom_range(TRACKERS - 1);
      for (int k = 0; k < TRACKERS && free_pick < 0; k++) begin
        int i;
        i = (start + k) % TRACKERS;
        if (pool_trk[i].busy && pool_trk[i].due <= cycle) begin
          free_pick = i;
        end
      end
      if (free_pick >= 0) begin
        free_valid = 1;
        free_pool  = pool_trk[free_pick].pool;
        free_amo   = pool_trk[free_pick].amo;
      end
    end
  endtask

  // React to what the design did in this cycle
  function automatic void agents_observe();
    if (!rst_n) return;
    if (req_valid && req_ready) begin
      int s;
      s = int'(req.src);
      if (a_req_crd[s] > 0) begin
        a_req_crd[s]--;
        foreach (a_req[s][i]) begin
          if (a_req[s][i].state == RQ_SEND && a_req[s][i].msg.txn == req.txn) begin
            a_req[s][i].state = RQ_HOME;
            break;
          end
        end
        a_sent++;
      end
    end
    if (rsp_in_valid && rsp_in_ready && a_rsp_crd[int'(rsp_in_src)] > 0)
      a_rsp_crd[int'(rsp_in_src)]--;
    if (dat_in_valid && dat_in_ready && a_dat_crd[int'(dat_in_src)] > 0)
      a_dat_crd[int'(dat_in_src)]--;

    // Credits seen in this cycle are usable from the next one
    for (int s = 0; s < AGENTS; s++) begin
      if (req_crd[s]) a_req_crd[s]++;
      if (rsp_in_crd[s]) a_rsp_crd[s]++;
      if (dat_in_crd[s]) a_dat_crd[s]++;
      if (a_req_crd[s] > REQ_CREDITS || a_rsp_crd[s] > RSP_IN_CREDITS ||
          a_dat_crd[s] > DAT_IN_CREDITS) begin
        fail($sformatf("source %0d holds more credits than granted", s));
      end
    end

    if (pick) begin
      if (pool_trk[int'(alloc_trk)].busy || !alloc_avail) begin
        fail("allocation of a busy tracker");
      end
      pool_trk[int'(alloc_trk)].busy = 1;
      pool_trk[int'(alloc_trk)].pool = picked.pool;
      pool_trk[int'(alloc_trk)].amo  = (picked.op == OP_ATOMIC);
      pool_trk[int'(alloc_trk)].due  = cycle + 3;
      if (hold_short == 1 || (hold_short == 2 && $urandom_range(1) == 0)) begin
        pool_trk[int'(alloc_trk)].due += longint'($urandom_range(30));
      end else begin
        pool_trk[int'(alloc_trk)].due += longint'($urandom_range(100, 700));
      end
      if (io_ready) io_pending = 0;
      else if (ras_ready) ras_pending = 0;
      else begin
        int s;
        bit found;
        s = int'(picked.src);
        found = 0;
        foreach (a_req[s][i]) begin
          if (!found && a_req[s][i].state == RQ_HOME && a_req[s][i].msg.txn == picked.txn) begin
            a_req[s][i].state = RQ_DONE;
            found = 1;
            a_done++;
          end
        end
        if (!found) fail($sformatf("allocated request of source %0d not sent by it", s));
      end
    end
    if (free_valid) begin
      pool_trk[free_pick].busy = 0;
    end

    // Responses reach the agents
    if (rsp_valid && rsp_ready) begin
      int s;
      bit found;
      s = int'(rsp.dst);
      found = 0;
      if (rsp.op == RSP_RETRY) begin
        foreach (a_req[s][i]) begin
          if (!found && a_req[s][i].state == RQ_HOME && a_req[s][i].msg.txn == rsp.txn) begin
            if (is_wb(a_req[s][i].msg.op)) fail("write-back retried");
            a_req[s][i].state = RQ_RETRIED;
            a_req[s][i].msg.granted = 0;
            found = 1;
          end
        end
        if (!found) fail($sformatf("retry of a request source %0d does not have", s));
      end else if (rsp.op == RSP_CRD_GRANT) begin
        // Oldest retried request of that class, or an atomic
        foreach (a_req[s][i]) begin
          if (!found && a_req[s][i].state == RQ_RETRIED &&
              (rsp.amo ? (a_req[s][i].msg.op == REQ_ATOMIC) :
               (a_req[s][i].msg.op != REQ_ATOMIC && class_of(
                  a_req[s][i].msg.qos
              ) == int'(rsp.qos)))) begin
            a_req[s][i].state = RQ_SEND;
            a_req[s][i].msg.granted = 1;
            found = 1;
            fg_start(s, int'(a_req[s][i].msg.txn), rsp.amo ? 3 : int'(rsp.qos));
          end
        end
        if (!found) fail($sformatf("grant to source %0d with nothing retried", s));
      end
    end

    fg_check();

    // Retire finished requests
    for (int s = 0; s < AGENTS; s++) begin
      while (a_req[s].size() > 0 && a_req[s][0].state == RQ_DONE) void'(a_req[s].pop_front());
    end
  endfunction

  logic [15:0] age_limit_prev = '0;
  logic [15:0] age_limit_prev2 = '0;

  function automatic rec_t sample ();
    rec_t r;
    r.rst_n = rst_n;
    r.enable = cfg.enable;
    r.resv_wb = cfg.resv_wb;
    r.resv_c1 = cfg.resv_c1;
    r.resv_c2 = cfg.resv_c2;
    r.age_limit = cfg.age_limit;
    r.age_limit_prev = age_limit_prev;
    r.age_limit_prev2 = age_limit_prev2;
    age_limit_prev2 = age_limit_prev;
    age_limit_prev = cfg.age_limit;
    r.req_valid = req_valid;
    r.req = req;
    r.req_ready = req_ready;
    r.req_crd = req_crd;
    r.rsp_in_valid = rsp_in_valid;
    r.rsp_in_src = rsp_in_src;
    r.rsp_in_ok = rsp_in_ok;
    r.rsp_in_ready = rsp_in_ready;
    r.rsp_in_crd = rsp_in_crd;
    r.dat_in_valid = dat_in_valid;
    r.dat_in_src = dat_in_src;
    r.dat_in_ok = dat_in_ok;
    r.dat_in_ready = dat_in_ready;
    r.dat_in_crd = dat_in_crd;
    r.io_valid = io_valid;
    r.io_req = io_req;
    r.io_ready = io_ready;
    r.io_trk = io_trk;
    r.ras_valid = ras_valid;
    r.ras_req = ras_req;
    r.ras_ready = ras_ready;
    r.ras_trk = ras_trk;
    r.alloc_valid = pick;
    r.alloc = picked;
    r.alloc_trk = alloc_trk;
    r.alloc_avail = alloc_avail;
    r.free_valid = free_valid;
    r.free_pool = free_pool;
    r.free_amo = free_amo;
    r.rsp_valid = rsp_valid;
    r.rsp_ready = rsp_ready;
    r.rsp = rsp;
    r.retry_taken = dut.win_retry;
    r.retry_src = agent_t'(dut.win_id);
    r.grant_taken = dut.grant_now;
    r.grant_sel = dut.gsel;
    r.err = err;
    r.err_cnt = err_cnt;
    return r;
  endfunction

  // One clock cycle: drive at the falling edge, sample just after

  // The allocation register repeats the pick of the cycle before
  bit reg_want = 0;
  trk_req_t reg_req = '0;
  trk_t reg_trk = '0;
  bit free_prev = 0;

  function automatic void check_register();
    if (alloc_valid != reg_want) begin
      fail($sformatf("allocation register valid %0d, expected %0d", alloc_valid, reg_want));
    end else if (alloc_valid && (alloc != reg_req || alloc_tracker != reg_trk)) begin
      fail("allocation register differs from the pick");
    end
    reg_want = rst_n && pick;
    reg_req  = picked;
    reg_trk  = alloc_trk;
  endfunction

  // Invariants: the free count never goes below zero, and every grant not
  // yet used has a free tracker behind it
  function automatic void check_invariants();
    int free_cnt;
    int pending;
    int idle;
    pending = m_pend_amo + m_pend[0] + m_pend[1] + m_pend[2];
    free_cnt = int'(TRACKERS) - pending;
    for (int p = 0; p < 6; p++) free_cnt -= m_used[p];
    idle = 0;
    for (int i = 0; i < TRACKERS; i++) idle += int'(!pool_trk[i].busy);
    if (free_cnt < 0) fail($sformatf("free count %0d", free_cnt));
    if (int'(dut.u_pool.free_r) != free_cnt) begin
      fail($sformatf("free count %0d, expected %0d", dut.u_pool.free_r, free_cnt));
    end
    if (idle < pending) fail($sformatf("%0d grants pending with %0d trackers free", pending, idle));
  endfunction

  // Frees in the same cycle as each kind of decision
  function automatic void count_frees();
    bit grant;
    bit retry;
    grant = dut.grant_now;
    retry = dut.win_retry;
    if (free_valid && retry) n_free_retry++;
    if (free_valid && grant) n_free_grant++;
    if (free_valid && pick) n_free_pick++;
    if (free_valid && grant && pick) n_free_grant_pick++;
    if (grant && pick) n_grant_pick++;
    if (free_valid && free_prev && dut.u_wait.wq_nz != '0) n_free_b2b_full++;
    free_prev = free_valid;
  endfunction

  task automatic step();
    @(negedge clk);
    since_enable = (enable_want && !cfg.enable) ? 0 : since_enable + 1;
    first_out_of_reset = rst_n_want && !rst_n;
    rst_n = rst_n_want;
    cfg.enable = enable_want;
    cfg.age_limit = age_limit_want;
    drive();
    #1;
    cur = sample ();
    if (have_prev) model_step(prev, cycle - 1);
    check_register();
    if (rst_n) begin
      count_frees();
      check_invariants();
    end
    agents_observe();
    prev = cur;
    have_prev = 1;
    cycle++;
  endtask

  // Age limit writes under traffic. A lowering write takes the age that a
  // waiting head below the highest waiting class will have in the first
  // cycle of the new value, so the head crosses the new limit exactly
  // there. A few cycles later the base limit is written back.
  function automatic void plan_age_limit();
    int top;
    longint best;
    if (age_limit_hold > 0) begin
      age_limit_hold--;
      return;
    end
    if (age_limit_want != age_limit_base) begin
      age_limit_want = age_limit_base;
      age_limit_hold = $urandom_range(4, 20);
      return;
    end
    top = (m_wait[2].size() > 0) ? 2 : (m_wait[1].size() > 0) ? 1 :
        (m_wait[0].size() > 0) ? 0 : -1;
    if (top < 0) return;
    best = -1;
    for (int q = 0; q < 4; q++) begin
      if (q != top && m_wait[q].size() > 0) begin
        longint age;
        age = longint'(cycle) - m_wait[q][0].start;
        if (age > best && age < longint'(age_limit_base) &&
            age > longint'(cycle) - m_wait[top][0].start) begin
          best = age;
        end
      end
    end
    if (best >= 2) begin
      age_limit_want = 16'(best);
      age_limit_hold = $urandom_range(1, 3);
    end
  endfunction

  // -----------------------------------------------------------------------
  // Test sequence
  // -----------------------------------------------------------------------
  int unsigned cycles = 40000;

  function automatic bit drained();
    for (int s = 0; s < AGENTS; s++) begin
      if (open_count(s) > 0) return 0;
    end
    for (int i = 0; i < TRACKERS; i++) begin
      if (pool_trk[i].busy) return 0;
    end
    return !io_pending && !ras_pending;
  endfunction

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    for (int c = 0; c < 4; c++) n_grant[c] = 0;
    rst_n = 1'b0;
    cfg   = '0;
    // Half the runs use the reset values of the reservations
    if ($urandom_range(1) == 0) begin
      cfg.resv_wb = 4'd2;
      cfg.resv_c1 = 4'd1;
      cfg.resv_c2 = 4'd1;
    end else begin
      cfg.resv_wb = 4'($urandom_range(3));
      cfg.resv_c1 = 4'($urandom_range(3));
      cfg.resv_c2 = 4'($urandom_range(3));
    end
    // Waits grow with the number of sources, and the limit with them, so
    // that waiting heads still cross it at 64 agents
    cfg.age_limit = 16'($urandom_range(20, (AGENTS > 16) ? 300 * AGENTS / 16 : 300));
    age_limit_base = cfg.age_limit;
    age_limit_want = cfg.age_limit;
    $display("config: agents %0d trackers %0d resv wb %0d c1 %0d c2 %0d age limit %0d", AGENTS,
             TRACKERS, cfg.resv_wb, cfg.resv_c1, cfg.resv_c2, cfg.age_limit);
    for (int s = 0; s < AGENTS; s++) a_next_txn[s] = 0;
    agents_reset();
    model_reset();

    // Reset, then a while without enable: nothing may be accepted or granted
    rst_n_want = 0;
    repeat (4) step();
    rst_n_want = 1;
    repeat (20) begin
      step();
      if (req_ready || rsp_in_ready || dat_in_ready || req_crd != '0 || rsp_in_crd != '0 ||
          dat_in_crd != '0) begin
        fail("ready or credit before enable");
      end
    end
    enable_want = 1;

    // A resend that claims a grant nobody gave is logged and served as new
    repeat (12) step();
    begin
      int s;
      s = 1;
      a_req[s].push_back('{
                         msg: '{
                             op: REQ_GETS,
                             src: agent_t'(s),
                             txn: 8'd200,
                             addr: 42'h123,
                             qos: 2'd1,
                             granted: 1'b1,
                             amo: AMO_ADD,
                             dword: '0
                         },
                         state: RQ_SEND});
    end

    // Random traffic in phases of load and holding time, with a reset in
    // the middle and transfers without credits
    for (int unsigned c = 0; c < cycles; c++) begin
      if (c % 4000 == 0) begin
        // Short, long, or mixed holds, where the long ones fill the pool
        // and the short ones free trackers beside the retries and grants
        begin
          int h;
          h = $urandom_range(99);
          hold_short = (h < 30) ? 1 : (h < 65) ? 0 : 2;
        end
        load_pct   = $urandom_range(30, 100);
        err_phase  = (c == 0 || $urandom_range(99) < 40) ? 1 : 0;
      end
      plan_age_limit();
      if (c == cycles / 2) begin
        // Reset under traffic; the first cycle of reset already closes the ports
        rst_n_want  = 0;
        enable_want = 0;
        step();
        if (req_ready || rsp_in_ready || dat_in_ready) fail("ready in the first reset cycle");
        agents_reset();
        repeat (3) step();
        rst_n_want = 1;
        repeat (10) step();
        enable_want = 1;
      end
      step();
    end

    // Drain: no new work, short holds, every request must be served
    gen_on = 0;
    err_phase = 0;
    hold_short = 1;
    load_pct = 100;
    begin
      int unsigned waited;
      waited = 0;
      while (!drained() && waited < 20000) begin
        step();
        waited++;
      end
      if (!drained()) fail("requests or trackers left after the drain");
    end
    repeat (20) step();

    // Every credit back with its source
    for (int s = 0; s < AGENTS; s++) begin
      if (a_req_crd[s] != REQ_CREDITS || a_rsp_crd[s] != RSP_IN_CREDITS ||
          a_dat_crd[s] != DAT_IN_CREDITS) begin
        fail($sformatf(
             "source %0d ends with credits %0d %0d %0d", s, a_req_crd[s], a_rsp_crd[s], a_dat_crd[s]
             ));
      end
    end
    if (obs_err != exp_err) fail($sformatf("errors logged %0d, expected %0d", obs_err, exp_err));
    if (obs_err_cnt != exp_err) begin
      fail($sformatf("errors counted %0d, expected %0d", obs_err_cnt, exp_err));
    end

    // The run must have reached the cases it is meant to check
    $display("false granted resends beside another source's grant: class %0d, atomic %0d",
             n_false_grant[0], n_false_grant[1]);
    if (n_false_grant[0] == 0 || n_false_grant[1] == 0) begin
      fail("no resend marked granted without a grant while another source held one");
    end
    if (n_retry == 0 || n_retry_amo == 0 || n_grant[0] == 0 || n_grant[2] == 0 ||
        n_grant[3] == 0 || n_grant_aged == 0 || n_wb_wait == 0 || n_io == 0 || n_ras == 0 ||
        n_amo_cap == 0 || n_nocrd[0] == 0 || n_nocrd[1] == 0 || n_nocrd[2] == 0 ||
        n_free_retry == 0 || n_free_grant == 0 || n_free_pick == 0 || n_free_grant_pick == 0 ||
        n_free_b2b_full == 0 || n_grant_pick == 0 || n_io_hint == 0 || n_ras_hint == 0 ||
        n_age_first == 0 || n_age_second == 0 ||
        (DUE_GOALS && (n_io_due == 0 || n_ras_due == 0))) begin
      fail("coverage goal missed");
    end
    $display("allocs %0d retries %0d (atomic %0d, at cap %0d) grants c0 %0d c1 %0d c2 %0d amo %0d",
             n_alloc, n_retry, n_retry_amo, n_amo_cap, n_grant[0], n_grant[1], n_grant[2],
             n_grant[3]);
    $display("aged grants %0d, write-back waits %0d, write-back ahead of grant %0d", n_grant_aged,
             n_wb_wait, n_wb_over_grant);
    $display("grants a new age limit changes: in its first cycle %0d, in its second %0d",
             n_age_first, n_age_second);
    $display("granted allocations %0d, io %0d, ras %0d, protocol errors %0d", n_granted_alloc,
             n_io, n_ras, obs_err);
    $display("I/O allocations with STASH set %0d, RAS requests with a stray hint %0d", n_io_hint,
             n_ras_hint);
    $display("due allocations: io %0d, ras %0d; most grants past a waiting one %0d (bound %0d)",
             n_io_due, n_ras_due, n_int_passed_max, INT_PASS_BOUND);
    $display("transfers without a credit: REQ %0d, RSP in %0d, DATA in %0d", n_nocrd[0],
             n_nocrd[1], n_nocrd[2]);
    $display("frees beside a retry %0d, a grant %0d, a pick %0d, a grant and a pick %0d",
             n_free_retry, n_free_grant, n_free_pick, n_free_grant_pick);
    $display("frees back to back with sources waiting %0d, grants beside a pick %0d",
             n_free_b2b_full, n_grant_pick);
    $display("most grants past one aged source %0d (bound %0d), full wait queues %0d, longest wait %0d",
             n_passed_max, GRANT_PASS_BOUND, n_wait_full, n_grant_wait_max);
    if (errors == 0) begin
      $display("PASS tb_req_in (%0d cycles)", cycle);
    end else begin
      $display("FAIL tb_req_in: %0d errors", errors);
    end
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1, "tb_req_in failed");
  end

endmodule
