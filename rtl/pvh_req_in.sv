// Request intake and inbound credits. Every agent has a queue of
// REQ_CREDITS requests, and each cycle one queue head or one internal I/O or
// RAS request is given a tracker, or a RETRY when its class may not take
// one. Retried sources wait per class in age order, and a CRD_GRANT reserves
// a tracker for the resend, so a granted request is never retried. An I/O
// or RAS request that INT_PASS_GRANTS grants have passed holds back the
// grants that would take its room and goes ahead of the heads. The pick
// sees only registered room flags and ends in the allocation register, which
// the trackers, the data buffer and D0 take in the next cycle. The round
// robin over the heads runs in groups of eight, so the winner's kind is known
// a few gates after the group choice. Credits and queues, tracker accounting
// and the wait queues are submodules.
module pvh_req_in
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS          = FULL_AGENTS,
    parameter int unsigned TRACKERS        = FULL_TRACKERS,
    // Grants that may pass a waiting I/O or RAS request
    parameter int unsigned INT_PASS_GRANTS = INT_PASS_PER_AGENT * AGENTS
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

    // Tracker allocation. The pick takes the free list's head, and the
    // allocation register holds the request for the next cycle.
    output logic     o_pick,
    input  trk_t     i_alloc_trk,
    input  logic     i_alloc_avail,
    output logic     o_alloc_valid,
    output trk_req_t o_alloc,
    output trk_t     o_alloc_tracker,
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
  localparam int unsigned ARB_N = AGENTS + 2;
  localparam int unsigned ARB_IO = AGENTS;
  localparam int unsigned ARB_RAS = AGENTS + 1;
  localparam int unsigned POOLS = 6;
  localparam int unsigned WQ_N = 4;
  localparam int unsigned WQ_AMO = 3;
  localparam int unsigned ERR_KINDS = 4;
  localparam int unsigned ERR_PEND_W = 4;
  localparam int unsigned RSP_Q_DEPTH = 2;
  localparam int unsigned RSP_W = $bits(rsp_msg_t);

  typedef logic [SRC_W-1:0] src_t;

  // Error kinds, also the top nibble of the info field
  localparam int unsigned ERR_REQ_CRD = 0;
  localparam int unsigned ERR_RSP_CRD = 1;
  localparam int unsigned ERR_DAT_CRD = 2;
  localparam int unsigned ERR_GRANT = 3;

  function automatic pool_e class_pool(logic [1:0] cls);
    case (cls)
      2'd1: return POOL_C1;
      2'd2: return POOL_C2;
      default: return POOL_C0;
    endcase
  endfunction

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
  // Inbound credits and source queues
  // ---------------------------------------------------------------------
  logic req_fire;
  logic req_ok;
  logic rsp_fire;
  logic dat_fire;
  logic [AGENTS-1:0] q_valid;
  logic [AGENTS-1:0] q_ready;
  logic [AGENTS-1:0] q_wb;
  logic [AGENTS-1:0] q_amo;
  logic [AGENTS-1:0] q_granted;
  logic [AGENTS-1:0][1:0] q_cls;
  logic [AGENTS-1:0] q_pop;
  req_entry_t [AGENTS-1:0] head;

  assign req_fire = i_req_valid && o_req_ready;
  assign rsp_fire = i_rsp_in_valid && o_rsp_in_ready;
  assign dat_fire = i_dat_in_valid && o_dat_in_ready;

  pvh_req_in_src #(
      .AGENTS(AGENTS),
      .SRC_W (SRC_W)
  ) u_src (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_en          (en_r),
      .i_en_nxt      (i_cfg.enable),
      .i_req_fire    (req_fire),
      .i_req         (i_req),
      .o_req_ok      (req_ok),
      .i_rsp_fire    (rsp_fire),
      .i_rsp_src     (i_rsp_in_src),
      .o_rsp_ok      (o_rsp_in_ok),
      .i_dat_fire    (dat_fire),
      .i_dat_src     (i_dat_in_src),
      .o_dat_ok      (o_dat_in_ok),
      .o_req_crd     (o_req_crd),
      .o_rsp_crd     (o_rsp_in_crd),
      .o_dat_crd     (o_dat_in_crd),
      .i_pop         (q_pop),
      .o_head_valid  (q_valid),
      .o_head_ready  (q_ready),
      .o_head_wb     (q_wb),
      .o_head_amo    (q_amo),
      .o_head_granted(q_granted),
      .o_head_cls    (q_cls),
      .o_head        (head)
  );

  // Tracker room and grant choice, from the instances further down
  logic [POOLS-1:0] can1;
  logic [POOLS-1:0] can_new;
  logic [AGENTS-1:0][WQ_N-1:0] grant_open;
  logic amo_room1;
  logic amo_new;
  logic io_cap_ok;
  logic ras_cap_ok;
  logic [2:1] short_cls;
  logic io_due_r;
  logic ras_due_r;
  logic int_hold;
  logic [WQ_N-1:0] gsel;
  logic grant_cand;
  src_t grant_src;
  logic [1:0] grant_cls;
  logic grant_now;

  // ---------------------------------------------------------------------
  // Queue heads
  // ---------------------------------------------------------------------
  logic rsp_q_full;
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
  logic [QOS_CLASSES-1:0] can_new_cls;
  logic [AGENTS-1:0] hd_other;
  logic [AGENTS-1:0] wb_elig;
  logic any_wb;
  logic grant_ahead;
  logic io_elig;
  logic ras_elig;

  // Decide only on the queue's registered room, never on RSP-out ready
  assign rsp_free = !rsp_q_full;

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      hd_valid[s] = q_ready[s];
      hd_wb[s] = q_wb[s];
      hd_amo[s] = q_amo[s];
      hd_cls[s] = q_cls[s];
      hd_grant_ok[s] = q_granted[s] && !hd_wb[s] && (hd_amo[s] ? grant_open[s][WQ_AMO] :
          class_pending(grant_open[s][QOS_CLASSES-1:0], hd_cls[s]));
      // Resend without a grant of its own: handled as a new request, logged
      hd_grant_bad[s] = q_granted[s] && !hd_wb[s] && !hd_grant_ok[s];
      wb_elig[s] = hd_valid[s] && hd_wb[s] && can1[POOL_WB] && i_alloc_avail;
    end
  end

  assign any_wb = (wb_elig != '0);

  // A write-back that can go takes the tracker ahead of any grant. The
  // heads' other requests are formed with the grant that goes when no
  // write-back does, so they never wait for any_wb.
  assign grant_ahead = grant_cand && rsp_free && en_r;
  assign grant_now = grant_ahead && !any_wb;

  always_comb begin
    for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
      can_new_cls[c] = can_new[class_pool(2'(c))];
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      hd_new_ok[s] = class_pending(can_new_cls, hd_cls[s]) && (!hd_amo[s] || amo_new);
      hd_alloc_ok[s] = hd_valid[s] && i_alloc_avail &&
          (hd_wb[s] ? can1[POOL_WB] : (hd_grant_ok[s] || hd_new_ok[s]));
      hd_retry_ok[s] = hd_valid[s] && !hd_wb[s] && !hd_grant_ok[s] && !hd_new_ok[s] &&
          rsp_free && !grant_ahead;
      hd_other[s] = (hd_alloc_ok[s] && !hd_wb[s]) || hd_retry_ok[s];
    end
  end

  assign io_elig  = i_io_valid && i_alloc_avail && can_new[POOL_IO] && io_cap_ok;
  assign ras_elig = i_ras_valid && i_alloc_avail && can_new[POOL_RAS] && ras_cap_ok;

  // A due internal request below its cap stops every grant that would take
  // shared room. A class 1 or 2 grant that its own reservation covers
  // still goes.
  assign int_hold = (io_due_r && io_cap_ok) || (ras_due_r && ras_cap_ok);

  // ---------------------------------------------------------------------
  // One head a cycle
  // ---------------------------------------------------------------------
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (AGENTS + GROUP - 1) / GROUP;
  localparam int unsigned PAD = GROUPS * GROUP;

  // Winner's kind, as the groups carry it to the top
  typedef struct packed {
    logic       alloc;
    logic       amo;
    logic       granted;
    logic       grant_bad;
    logic       wb;
    logic [1:0] cls;
  } kind_t;

  // One round robin over the heads and RAS
  typedef struct packed {
    logic [ARB_N-1:0] early;
    logic             head;
    kind_t            kind;
    logic             heads_masked;
    logic             heads_req;
    logic             any_masked;
  } arb_pick_t;

  logic [ARB_N-1:0] arb_wb_req;
  logic [ARB_N-1:0] arb_other_req;
  logic [ARB_N-1:0] arb_early;
  logic [ARB_N-1:0] arb_grant;
  logic [ARB_N-1:0] arb_mask_r;
  logic arb_valid;
  logic io_first;
  logic io_take;
  logic ras_take;
  logic int_take;
  logic [AGENTS-1:0] early_src;
  logic early_head;
  logic early_alloc;
  logic early_granted;
  logic early_amo;
  logic [AGENTS-1:0] win_src;
  logic win_io;
  logic win_ras;
  logic win_alloc;
  logic win_retry;
  logic [AGENTS-1:0] retry_hit;
  logic win_wb;
  logic win_amo;
  logic win_granted;
  logic win_grant_bad;
  logic [1:0] win_cls;
  req_entry_t win_hd;
  src_t win_id;
  kind_t [PAD-1:0] pad_kind;
  kind_t early_kind;
  arb_pick_t pick_wb;
  arb_pick_t pick_other;

  // Bit i set when any bit at or below i is set, in log2 levels
  function automatic logic [ARB_N-1:0] prefix_or(logic [ARB_N-1:0] vec);
    logic [ARB_N-1:0] acc;
    acc = vec;
    for (int unsigned step = 1; step < ARB_N; step = step * 2) begin
      acc = acc | (acc << step);
    end
    return acc;
  endfunction

  // The lowest requesting head at or above the pointer wins, else RAS if it
  // is above the pointer, else the lowest requesting head, else RAS. Each
  // group finds its lowest head and that head's kind for both halves, and
  // the top picks the lowest group, so the result is that of one flat round
  // robin. The I/O request is left out.
  function automatic arb_pick_t group_pick(logic [ARB_N-1:0] req, logic [ARB_N-1:0] mask,
                                           kind_t [PAD-1:0] kinds);
    logic [ARB_N-1:0] masked;
    logic [PAD-1:0] pad_masked;
    logic [PAD-1:0] pad_req;
    logic [GROUP-1:0] member_masked[GROUPS];
    logic [GROUP-1:0] member_req[GROUPS];
    logic [GROUPS-1:0] group_masked;
    logic [GROUPS-1:0] group_req;
    kind_t kind_masked[GROUPS];
    kind_t kind_req[GROUPS];
    logic [GROUPS-1:0] top_masked;
    logic [GROUPS-1:0] top_req;
    kind_t top_kind_masked;
    kind_t top_kind_req;
    arb_pick_t result;

    masked = req & mask;
    pad_masked = '0;
    pad_req = '0;
    pad_masked[AGENTS-1:0] = masked[AGENTS-1:0];
    pad_req[AGENTS-1:0] = req[AGENTS-1:0];
    for (int unsigned g = 0; g < GROUPS; g++) begin
      member_masked[g] = GROUP'(lowest_onehot(pick_vec_t'(pad_masked[g*GROUP+:GROUP])));
      member_req[g] = GROUP'(lowest_onehot(pick_vec_t'(pad_req[g*GROUP+:GROUP])));
      group_masked[g] = (pad_masked[g*GROUP+:GROUP] != '0);
      group_req[g] = (pad_req[g*GROUP+:GROUP] != '0);
      kind_masked[g] = '0;
      kind_req[g] = '0;
      for (int unsigned i = 0; i < GROUP; i++) begin
        if (member_masked[g][i]) begin
          kind_masked[g] = kind_masked[g] | kinds[g*GROUP+i];
        end
        if (member_req[g][i]) begin
          kind_req[g] = kind_req[g] | kinds[g*GROUP+i];
        end
      end
    end

    top_masked = GROUPS'(lowest_onehot(pick_vec_t'(group_masked)));
    top_req = GROUPS'(lowest_onehot(pick_vec_t'(group_req)));
    result.heads_masked = (group_masked != '0);
    result.heads_req = (group_req != '0);
    result.any_masked = result.heads_masked || masked[ARB_RAS];

    top_kind_masked = '0;
    top_kind_req = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (top_masked[g]) begin
        top_kind_masked = top_kind_masked | kind_masked[g];
      end
      if (top_req[g]) begin
        top_kind_req = top_kind_req | kind_req[g];
      end
    end
    result.early = '0;
    for (int unsigned s = 0; s < AGENTS; s++) begin
      result.early[s] = result.any_masked ?
          (top_masked[s/GROUP] && member_masked[s/GROUP][s%GROUP]) :
          (top_req[s/GROUP] && member_req[s/GROUP][s%GROUP]);
    end
    if (result.any_masked) begin
      result.head = result.heads_masked;
      result.kind = top_kind_masked;
      result.early[ARB_RAS] = !result.heads_masked;
    end else begin
      result.head = result.heads_req;
      result.kind = top_kind_req;
      result.early[ARB_RAS] = !result.heads_req && req[ARB_RAS];
    end
    return result;
  endfunction

  always_comb begin
    pad_kind = '0;
    for (int unsigned s = 0; s < AGENTS; s++) begin
      pad_kind[s] = '{
          alloc: hd_alloc_ok[s],
          amo: hd_amo[s],
          granted: hd_grant_ok[s],
          grant_bad: hd_grant_bad[s],
          wb: hd_wb[s],
          cls: hd_cls[s]
      };
    end
  end

  // The write-backs and the other requests are picked side by side, and
  // any_wb chooses at the end
  assign arb_wb_req = {2'b00, wb_elig};
  assign arb_other_req = {ras_elig, 1'b0, hd_other};
  assign pick_wb = group_pick(arb_wb_req, arb_mask_r, pad_kind);
  assign pick_other = group_pick(arb_other_req, arb_mask_r, pad_kind);

  assign arb_early = any_wb ? pick_wb.early : pick_other.early;
  assign early_head = any_wb ? pick_wb.head : pick_other.head;
  assign early_kind = any_wb ? pick_wb.kind : pick_other.kind;

  // The I/O valid arrives late from pvh_iocoh, so it only decides at the
  // end whether I/O, which sits between the heads and RAS, comes first. A
  // due I/O or RAS request takes the pick from the heads in the same way.
  assign io_first = arb_mask_r[ARB_IO] ? !pick_other.heads_masked :
      (!pick_other.any_masked && !pick_other.heads_req);
  assign io_take = io_elig && !any_wb && (io_first || io_due_r);
  assign ras_take = ras_elig && !any_wb && ras_due_r && !io_take;
  assign int_take = io_take || ras_take;
  assign arb_grant = io_take ? ARB_N'(1) << ARB_IO : ras_take ? ARB_N'(1) << ARB_RAS : arb_early;
  assign arb_valid = any_wb || (arb_other_req != '0) || io_take;

  // Pointer: every position above the winner
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arb_mask_r <= '1;
    end else if (arb_valid) begin
      arb_mask_r <= prefix_or(arb_grant) << 1;
    end
  end

  assign early_src = arb_early[AGENTS-1:0];

  // Winner's fields, by its one-hot bit
  always_comb begin
    win_hd = '0;
    win_id = '0;
    for (int unsigned s = 0; s < AGENTS; s++) begin
      if (early_src[s]) begin
        win_hd = win_hd | head[s];
        win_id = win_id | src_t'(s);
      end
    end
  end

  assign win_wb = early_head && early_kind.wb;
  assign early_amo = early_head && early_kind.amo;
  assign early_granted = early_head && early_kind.granted;
  assign win_grant_bad = early_head && early_kind.grant_bad;
  assign win_cls = early_head ? early_kind.cls : 2'd0;
  assign early_alloc = arb_early[ARB_RAS] || (early_head && early_kind.alloc);

  // A head or RAS picked early loses to I/O when I/O comes first, and a
  // head loses to a due RAS request
  assign win_io = io_take;
  assign win_ras = (arb_early[ARB_RAS] && !io_take) || ras_take;
  assign win_src = int_take ? '0 : early_src;
  assign win_amo = early_amo && !int_take;
  assign win_granted = early_granted && !int_take;
  assign win_alloc = int_take || early_alloc;
  assign win_retry = early_head && !early_kind.alloc && !int_take;
  // The retried head as a one-hot vector, from each head's own flag
  assign retry_hit = win_src & ~hd_alloc_ok;
  assign q_pop = win_src;

  // Picked request
  logic pick_valid;
  trk_req_t pick_req;

  always_comb begin
    pick_req = '0;
    if (win_io || win_ras) begin
      pick_req.op   = win_io ? i_io_req.op : i_ras_req.op;
      pick_req.txn  = win_io ? i_io_req.tag : i_ras_req.tag;
      pick_req.addr = win_io ? i_io_req.addr : i_ras_req.addr;
      pick_req.hint = win_io ? i_io_req.hint : '0;
      pick_req.amo  = AMO_ADD;
      pick_req.pool = win_io ? POOL_IO : POOL_RAS;
    end else begin
      pick_req.op = trk_op_e'({1'b0, win_hd.op});
      pick_req.src = agent_t'(win_id);
      pick_req.txn = win_hd.txn;
      pick_req.addr = win_hd.addr;
      pick_req.qos = win_cls;
      pick_req.amo = win_hd.amo;
      pick_req.dword = win_hd.dword;
      pick_req.pool = win_wb ? POOL_WB : class_pool(win_cls);
    end
  end

  assign pick_valid = win_alloc;
  assign o_pick = pick_valid;
  assign o_io_ready = win_io;
  assign o_ras_ready = win_ras;
  assign o_io_trk = i_alloc_trk;
  assign o_ras_trk = i_alloc_trk;

  // Grants that pass a waiting I/O or RAS request, counted until it is
  // taken or drops its valid
  localparam int unsigned PASS_W = $clog2(INT_PASS_GRANTS + 1);

  logic [PASS_W-1:0] io_pass_r;
  logic [PASS_W-1:0] ras_pass_r;
  logic [PASS_W-1:0] io_pass_nxt;
  logic [PASS_W-1:0] ras_pass_nxt;

  function automatic logic [PASS_W-1:0] count_pass(logic [PASS_W-1:0] count, logic waiting,
                                                   logic passed);
    if (!waiting) begin
      return '0;
    end else if (passed && (count != PASS_W'(INT_PASS_GRANTS))) begin
      return count + 1'b1;
    end
    return count;
  endfunction

  assign io_pass_nxt  = count_pass(io_pass_r, i_io_valid && !win_io, grant_now);
  assign ras_pass_nxt = count_pass(ras_pass_r, i_ras_valid && !win_ras, grant_now);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      io_pass_r  <= '0;
      ras_pass_r <= '0;
      io_due_r   <= 1'b0;
      ras_due_r  <= 1'b0;
    end else begin
      io_pass_r  <= io_pass_nxt;
      ras_pass_r <= ras_pass_nxt;
      io_due_r   <= (io_pass_nxt == PASS_W'(INT_PASS_GRANTS));
      ras_due_r  <= (ras_pass_nxt == PASS_W'(INT_PASS_GRANTS));
    end
  end

  // Allocation register
  logic alloc_valid_r;
  trk_req_t alloc_r;
  trk_t alloc_tracker_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_valid_r <= 1'b0;
    end else begin
      alloc_valid_r <= pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid) begin
      alloc_r <= pick_req;
      alloc_tracker_r <= i_alloc_trk;
    end
  end

  assign o_alloc_valid = alloc_valid_r;
  assign o_alloc = alloc_r;
  assign o_alloc_tracker = alloc_tracker_r;

  // ---------------------------------------------------------------------
  // Tracker accounting and wait queues
  // ---------------------------------------------------------------------
  pvh_req_in_pool #(
      .TRACKERS(TRACKERS),
      .POOLS   (POOLS),
      .WQ_N    (WQ_N)
  ) u_pool (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_resv_wb      (i_cfg.resv_wb),
      .i_resv_c1      (i_cfg.resv_c1),
      .i_resv_c2      (i_cfg.resv_c2),
      .i_alloc_valid  (pick_valid),
      .i_alloc_pool   (pick_req.pool),
      .i_alloc_granted(win_granted),
      .i_alloc_amo    (win_amo),
      .i_alloc_cls    (win_cls),
      .i_grant_now    (grant_now),
      .i_grant_ahead  (grant_ahead),
      .i_gsel         (gsel),
      .i_free_valid   (i_free_valid),
      .i_free_pool    (i_free_pool),
      .i_free_amo     (i_free_amo),
      .o_can1         (can1),
      .o_can_new      (can_new),
      .o_amo_room1    (amo_room1),
      .o_amo_new      (amo_new),
      .o_short        (short_cls),
      .o_io_cap_ok    (io_cap_ok),
      .o_ras_cap_ok   (ras_cap_ok)
  );

  // Granted resend that uses its source's grant
  logic [AGENTS-1:0] use_hit;

  assign use_hit = win_granted ? win_src : '0;

  pvh_req_in_wait #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS),
      .SRC_W   (SRC_W),
      .WQ_N    (WQ_N)
  ) u_wait (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_age_limit (i_cfg.age_limit),
      .i_room      ({
        can1[POOL_C0] && amo_room1 && !int_hold,
        can1[POOL_C2] && (!int_hold || short_cls[2]),
        can1[POOL_C1] && (!int_hold || short_cls[1]),
        can1[POOL_C0] && !int_hold
      }),
      .i_retry_hit (retry_hit),
      .i_retry_src (win_id),
      .i_head_amo  (hd_amo),
      .i_head_cls  (q_cls),
      .o_gsel      (gsel),
      .o_grant_cand(grant_cand),
      .o_grant_src (grant_src),
      .o_grant_cls (grant_cls),
      .i_grant_now (grant_now),
      .i_use_hit   (use_hit),
      .i_use_amo   (win_amo),
      .i_use_cls   (win_cls),
      .o_grant_open(grant_open)
  );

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

  logic rsp_push;
  logic rsp_pop;
  logic rsp_q_empty;
  logic [$clog2(RSP_Q_DEPTH+1)-1:0] rsp_q_count;
  rsp_msg_t rsp_q_out;

  assign rsp_push = grant_now || win_retry;
  assign rsp_pop  = o_rsp_valid && i_rsp_ready;

  pvh_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_Q_DEPTH)
  ) u_rsp_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rsp_push),
      .i_data (rsp_nxt),
      .o_full (rsp_q_full),
      .i_pop  (rsp_pop),
      .o_data (rsp_q_out),
      .o_empty(rsp_q_empty),
      .o_count(rsp_q_count)
  );

  assign o_rsp_valid = !rsp_q_empty;
  assign o_rsp = rsp_q_out;

  // ---------------------------------------------------------------------
  // Protocol errors. Every event is counted where it is found. Each kind
  // also counts its events whose details are not yet reported and keeps the
  // latest one's details; the port reports one event a cycle, so a flood of
  // one kind drops details but never counts.
  // ---------------------------------------------------------------------
  logic [ERR_KINDS-1:0] err_hit;
  err_evt_t err_in[ERR_KINDS];
  err_evt_t err_last_r[ERR_KINDS];
  logic [ERR_PEND_W-1:0] err_pend_r[ERR_KINDS];
  logic [ERR_CNT_W-1:0] err_found_r;
  logic [ERR_KINDS-1:0] err_send;
  err_evt_t err_r;

  always_comb begin
    err_hit[ERR_REQ_CRD] = req_fire && !req_ok;
    err_hit[ERR_RSP_CRD] = rsp_fire && !o_rsp_in_ok;
    err_hit[ERR_DAT_CRD] = dat_fire && !o_dat_in_ok;
    err_hit[ERR_GRANT] = win_grant_bad && !int_take;
    err_in[ERR_REQ_CRD] = '{
        valid: 1'b1,
        kind: ERR_PROTOCOL,
        addr: i_req.addr,
        info: {4'(ERR_REQ_CRD), i_req.src, 3'd0, i_req.op}
    };
    err_in[ERR_RSP_CRD] = '{
        valid: 1'b1,
        kind: ERR_PROTOCOL,
        addr: '0,
        info: {4'(ERR_RSP_CRD), i_rsp_in_src, 6'd0}
    };
    err_in[ERR_DAT_CRD] = '{
        valid: 1'b1,
        kind: ERR_PROTOCOL,
        addr: '0,
        info: {4'(ERR_DAT_CRD), i_dat_in_src, 6'd0}
    };
    err_in[ERR_GRANT] = '{
        valid: 1'b1,
        kind: ERR_PROTOCOL,
        addr: win_hd.addr,
        info: {4'(ERR_GRANT), agent_t'(win_id), 3'd0, win_hd.op}
    };
  end

  logic [ERR_CNT_W-1:0] err_found;

  always_comb begin
    err_found = '0;
    for (int unsigned k = 0; k < ERR_KINDS; k++) begin
      err_found = err_found + ERR_CNT_W'(err_hit[k]);
    end
  end

  always_comb begin
    err_send = '0;
    for (int unsigned k = 0; k < ERR_KINDS; k++) begin
      if ((err_pend_r[k] != '0) && (err_send == '0)) begin
        err_send[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned k = 0; k < ERR_KINDS; k++) begin
        err_pend_r[k] <= '0;
      end
      err_found_r <= '0;
      err_r <= '0;
    end else begin
      err_found_r <= err_found;
      err_r <= '0;
      for (int unsigned k = 0; k < ERR_KINDS; k++) begin
        if (err_send[k]) begin
          err_r <= err_last_r[k];
        end
        if (err_hit[k] && (err_pend_r[k] != '1)) begin
          err_pend_r[k] <= err_pend_r[k] + 1'b1 - ERR_PEND_W'(err_send[k]);
        end else if (err_send[k]) begin
          err_pend_r[k] <= err_pend_r[k] - 1'b1;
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

  // Register fields other units use, the response queue's count, the RAS
  // request's hint, which is always clear, and the write-back pick's flags
  // for the I/O request, which never goes beside a write-back
  logic unused_in;
  assign unused_in = ^{
      i_cfg,
      can1[POOL_IO],
      can1[POOL_RAS],
      rsp_q_count,
      i_ras_req.hint,
      pick_wb.heads_masked,
      pick_wb.heads_req,
      pick_wb.any_masked
  };

  always_comb begin
    o_err_cnt = '0;
    o_err_cnt[ERR_PROTOCOL] = err_found_r;
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_alloc_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid |-> i_alloc_avail);
  // A granted resend always finds a free tracker
  a_granted_finds_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hd_valid & hd_grant_ok) != '0 |-> i_alloc_avail);
  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));
  a_head_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hd_valid == (en_r ? q_valid : '0));
  a_retry_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_retry == (retry_hit != '0));
  a_one_claim_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({win_retry, pick_valid}));
  a_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_push |-> !rsp_q_full);
  a_rsp_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(grant_now && win_retry));
  a_granted_never_retried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_retry |-> !win_granted && !win_wb);
  // A due internal request with room goes ahead of every head, I/O first
  a_io_due_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      io_due_r && io_elig && !any_wb |-> win_io);
  a_ras_due_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ras_due_r && ras_elig && !any_wb && !win_io |-> win_ras);
  a_due_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (io_due_r == (io_pass_r == PASS_W'(INT_PASS_GRANTS))) &&
      (ras_due_r == (ras_pass_r == PASS_W'(INT_PASS_GRANTS))));
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_req_ready && !o_rsp_in_ready && !o_dat_in_ready);

  // The groups pick what one flat round robin picks, with the kind of the
  // head that won
  logic [ARB_N-1:0] arb_req;
  logic [ARB_N-1:0] arb_masked;
  logic [ARB_N-1:0] flat_masked;
  logic [ARB_N-1:0] flat_req;

  assign arb_req = any_wb ? arb_wb_req : arb_other_req;
  assign arb_masked = arb_req & arb_mask_r;
  assign flat_masked = arb_masked & ~(prefix_or(arb_masked) << 1);
  assign flat_req = arb_req & ~(prefix_or(arb_req) << 1);

  a_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arb_early == ((arb_masked != '0) ? flat_masked : flat_req));
  a_winner_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (early_head == (early_src != '0)) && (!early_head || (early_kind == pad_kind[win_id])));
`endif

endmodule
