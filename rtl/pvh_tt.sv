// Transaction trackers. A tracker holds one operation from allocation to
// completion: its line, the needs that its D3 decisions set and the sticky
// events that meet them. In the cycle after allocation the new line is
// compared with every tracker, and a match links the new tracker behind the
// tail of that line's wait chain. Pass requests of all trackers are
// arbitrated into one registered candidate for D0 a cycle.
module pvh_tt
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SETS = FULL_SETS
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Allocation from pvh_req_in
    input  logic     i_alloc_valid,
    input  trk_req_t i_alloc,
    output trk_t     o_alloc_trk,
    output logic     o_alloc_avail,

    // Completion, one tracker a cycle
    output logic  o_free_valid,
    output trk_t  o_free_trk,
    output pool_e o_free_pool,
    output logic  o_free_amo,

    // Pass candidate to D0; the kill applies to the pass taken one cycle earlier
    output logic  o_pass_valid,
    input  logic  i_pass_ready,
    output pass_t o_pass,
    output logic  o_pass_kill,

    // D3 decision
    input act_t i_act,

    // Wake-ups for parked passes
    input logic i_install_valid,
    input set_t i_install_set,
    input way_t i_install_way,
    input logic i_way_free_valid,
    input set_t i_way_free_set,
    input logic i_vcrd_free,

    // RSP in, credit-checked
    input logic     i_rsp_in_valid,
    input rsp_msg_t i_rsp_in,

    // Per-tracker events
    input logic [TRACKERS-1:0] i_evt_full,
    input logic [TRACKERS-1:0] i_evt_wr,
    input logic [TRACKERS-1:0] i_evt_fwd,
    input logic [TRACKERS-1:0] i_evt_rsp,
    input logic [TRACKERS-1:0] i_evt_operand,
    input logic [TRACKERS-1:0] i_evt_alu,
    input logic [TRACKERS-1:0] i_evt_io,
    input logic [TRACKERS-1:0] i_evt_dat_in,

    // Trackers that accept DATA in beats
    output logic [TRACKERS-1:0] o_dat_expect,

    // Atomic execution
    output logic    o_amo_go_valid,
    output amo_go_t o_amo_go,

    // I/O operation finished (data in the slot for reads)
    output logic o_io_done_valid,
    output trk_t o_io_done_trk,
    output logic o_io_done_err,

    // Slot emptied before a look-up that follows a recovery
    output logic o_clear_valid,
    output trk_t o_clear_trk,

    output err_evt_t o_err,

    output err_cnt_t o_err_cnt
);

  localparam int unsigned ID_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam int unsigned FL_CNT_W = $clog2(TRACKERS + 1);
  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned TICK_W = 8;  // timeout prescaler, 256 cycles
  localparam int unsigned STAMP_W = 16;
  localparam logic [AGENTS_MAX-1:0] AGENT_MASK = AGENTS_MAX'((32'd1 << AGENTS) - 1);

  typedef logic [ID_W-1:0] id_t;
  typedef logic [TRACKERS-1:0] tvec_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [SET_W-1:0] set_idx_t;

  // Replies a tracker waits for
  typedef enum logic [1:0] {
    RK_OWNER  = 2'd0,
    RK_INV    = 2'd1,
    RK_RECALL = 2'd2
  } reply_kind_e;

  // What a timed-out tracker waits for, logged beside its opcode
  typedef enum logic [3:0] {
    PH_CHAIN   = 4'd0,
    PH_PASS    = 4'd1,
    PH_FLIGHT  = 4'd2,
    PH_PARKED  = 4'd3,
    PH_REPLIES = 4'd4,
    PH_RELOOK  = 4'd5,
    PH_COMPACK = 4'd6,
    PH_DATA    = 4'd7,
    PH_OPERAND = 4'd8,
    PH_ALU     = 4'd9,
    PH_MEMWR   = 4'd10,
    PH_JOBS    = 4'd11,
    PH_IO      = 4'd12,
    PH_DONE    = 4'd13
  } phase_e;

  // Request copy, written at allocation only
  typedef struct packed {
    trk_op_e    op;
    agent_t     src;
    txn_t       txn;
    line_addr_t addr;
    amo_op_e    amo;
    dword_idx_t dword;
    pool_e      pool;
    logic       bad_addr;
  } info_t;

  // Tracker control
  typedef struct packed {
    logic        valid;
    logic        tail;      // last of its line's chain
    logic        blocked;   // waits for its chain predecessor
    id_t         pred;
    logic        preq;      // wants a pass of kind pkind
    pass_kind_e  pkind;
    logic        flight;    // pass taken into D0, decision not yet seen
    logic        parked;
    park_e       park_on;
    set_idx_t    park_set;
    way_t        park_way;
    need_t       need;
    logic        cack;      // sticky events
    logic        full;
    logic        wr;
    logic        alu;
    logic        io;
    logic        opnd;
    logic        datin;     // last DATA in beat of a reply with data arrived
    logic        fwd_need;  // FWD or RSP job armed and not yet sent
    logic        fwd_done;
    logic        rsp_need;
    logic        rsp_done;
    logic        error;
    logic        amo_sent;
    logic        io_sent;
    logic        rphase;    // replies outstanding, RESOLVE or RECOVER follows
    reply_kind_e rkind;
    agent_vec_t  pending;
    logic        recover;
    logic        relook;    // look up again once the RECOVER needs are met
    logic        rdata;
    agent_vec_t  acked;
    agent_t      owner;
    rsp_op_e     reply;
    logic        logged;
    stamp_t      stamp;
  } ctl_t;

  function automatic id_t next_id(id_t ptr);
    return (ptr == id_t'(TRACKERS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic is_io_op(trk_op_e op);
    return (op == OP_IO_READ) || (op == OP_IO_WR_FULL) || (op == OP_IO_WR_PART);
  endfunction

  function automatic logic park_wake(park_e on, set_idx_t pset, way_t pway, logic inst_valid,
                                     set_idx_t inst_set, way_t inst_way, logic wfree_valid,
                                     set_idx_t wfree_set, logic vcrd);
    case (on)
      PARK_FILL: return inst_valid && (pset == inst_set) && (pway == inst_way);
      PARK_WAY:  return wfree_valid && (pset == wfree_set);
      PARK_VCRD: return vcrd;
      default:   return 1'b0;
    endcase
  endfunction

  ctl_t ctl_r[TRACKERS];
  ctl_t ctl_nxt[TRACKERS];
  info_t info_r[TRACKERS];

  // ---------------------------------------------------------------------
  // Bad address, judged from the registers at allocation
  // ---------------------------------------------------------------------
  logic [AXI_ADDR_W:0] dir_end_r;
  info_t alloc_info;
  lidx_t alloc_lidx;
  axi_addr_t alloc_mem;
  logic alloc_hash_ok;
  logic alloc_range_ok;
  logic alloc_carve;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dir_end_r <= '0;
    end else begin
      dir_end_r <= {1'b0, i_cfg.dir_base} + (AXI_ADDR_W + 1)'({i_cfg.dir_blocks, 6'd0});
    end
  end

  assign alloc_lidx = line_index(i_alloc.addr);
  assign alloc_mem = line_byte_addr(i_alloc.addr);
  assign alloc_hash_ok = (i_alloc.addr[HASH_W-1:0] == slice_bits(i_cfg, alloc_lidx));
  assign alloc_range_ok = (block_index(i_alloc.addr) < BLK_W'(i_cfg.dir_blocks));
  assign alloc_carve = (alloc_mem >= i_cfg.dir_base) && ({1'b0, alloc_mem} < dir_end_r);

  always_comb begin
    alloc_info = '{
        op: i_alloc.op,
        src: i_alloc.src,
        txn: i_alloc.txn,
        addr: i_alloc.addr,
        amo: i_alloc.amo,
        dword: i_alloc.dword,
        pool: i_alloc.pool,
        bad_addr: !alloc_hash_ok || !alloc_range_ok || alloc_carve
    };
  end

  // ---------------------------------------------------------------------
  // Free list: a FIFO of ids behind one registered free id
  // ---------------------------------------------------------------------
  id_t fl_mem_r[TRACKERS];
  id_t fl_rd_r;
  id_t fl_wr_r;
  logic [FL_CNT_W-1:0] fl_cnt_r;
  logic head_valid_r;
  id_t head_r;
  logic comp_fire;
  id_t comp_id;
  logic fl_refill;
  logic fl_pop;
  logic fl_push;

  assign fl_refill = !head_valid_r || i_alloc_valid;
  assign fl_pop = fl_refill && (fl_cnt_r != '0);
  assign fl_push = comp_fire && !(fl_refill && (fl_cnt_r == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        fl_mem_r[i] <= id_t'(i + 1);
      end
      fl_rd_r <= '0;
      fl_wr_r <= id_t'(TRACKERS - 1);
      fl_cnt_r <= FL_CNT_W'(TRACKERS - 1);
      head_valid_r <= 1'b1;
      head_r <= '0;
    end else begin
      if (fl_push) begin
        fl_mem_r[fl_wr_r] <= comp_id;
        fl_wr_r <= next_id(fl_wr_r);
      end
      if (fl_pop) begin
        fl_rd_r <= next_id(fl_rd_r);
      end
      fl_cnt_r <= fl_cnt_r + FL_CNT_W'(fl_push) - FL_CNT_W'(fl_pop);
      if (fl_refill) begin
        if (fl_cnt_r != '0) begin
          head_valid_r <= 1'b1;
          head_r <= fl_mem_r[fl_rd_r];
        end else begin
          head_valid_r <= comp_fire;
          head_r <= comp_id;
        end
      end
    end
  end

  assign o_alloc_trk   = trk_t'(head_r);
  assign o_alloc_avail = head_valid_r;

  // Request copy
  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      info_r[head_r] <= alloc_info;
    end
  end

  // ---------------------------------------------------------------------
  // Flag vectors
  // ---------------------------------------------------------------------
  tvec_t valid_v;
  tvec_t tail_v;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      valid_v[t] = ctl_r[t].valid;
      tail_v[t]  = ctl_r[t].tail;
    end
  end

  // ---------------------------------------------------------------------
  // Line compare of the tracker allocated last cycle
  // ---------------------------------------------------------------------
  logic new_valid_r;
  id_t new_id_r;
  line_addr_t new_addr_r;
  tvec_t new_mask;
  tvec_t cam_hit;
  tvec_t comp_grant;
  logic link;
  id_t link_id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_valid_r <= 1'b0;
      new_id_r <= '0;
      new_addr_r <= '0;
    end else begin
      new_valid_r <= i_alloc_valid;
      if (i_alloc_valid) begin
        new_id_r   <= head_r;
        new_addr_r <= i_alloc.addr;
      end
    end
  end

  always_comb begin
    new_mask = '0;
    new_mask[new_id_r] = new_valid_r;
    link_id = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      cam_hit[t] = new_valid_r && valid_v[t] && tail_v[t] && !new_mask[t] &&
          (info_r[t].addr == new_addr_r);
      if (cam_hit[t]) begin
        link_id = link_id | id_t'(t);
      end
    end
  end

  // A tail that completes in this cycle leaves nothing to wait for, so the
  // new tracker stays at the head and its lookup goes on.
  assign link = ((cam_hit & ~comp_grant) != '0);

  // ---------------------------------------------------------------------
  // Pass candidate
  // ---------------------------------------------------------------------
  logic  cand_valid_r;
  pass_t cand_r;
  logic  cand_new_r;
  logic  cand_doomed_r;
  logic  cand_doomed;
  logic  cand_take;
  logic  cand_free;
  logic  cand_bypass;
  logic  kill_r;
  tvec_t flight_set;
  tvec_t cand_hold;
  tvec_t arb_req;
  tvec_t arb_grant;
  id_t   arb_index;
  logic  arb_valid;
  pass_t arb_pass;

  assign cand_doomed = cand_doomed_r || (cand_new_r && link);
  assign cand_take   = cand_valid_r && i_pass_ready;
  assign cand_free   = !cand_valid_r || cand_take;
  assign cand_bypass = cand_free && !arb_valid && i_alloc_valid;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      arb_req[t] = ctl_r[t].valid && ctl_r[t].preq && !new_mask[t];
    end
  end

  pvh_arb_rr #(
      .N(TRACKERS)
  ) u_pass_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (arb_req),
      .i_advance(cand_free),
      .o_grant  (arb_grant),
      .o_index  (arb_index),
      .o_valid  (arb_valid)
  );

  always_comb begin
    arb_pass = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      pass_t one;
      one = '{
          kind: ctl_r[t].pkind,
          trk: trk_t'(t),
          op: info_r[t].op,
          src: info_r[t].src,
          txn: info_r[t].txn,
          addr: info_r[t].addr,
          amo: info_r[t].amo,
          dword: info_r[t].dword,
          owner: ctl_r[t].owner,
          reply: ctl_r[t].reply,
          reply_data: ctl_r[t].rdata,
          acked: ctl_r[t].acked,
          bad_addr: info_r[t].bad_addr
      };
      // A lookup carries no reply
      if (ctl_r[t].pkind == PASS_LOOKUP) begin
        one.owner = '0;
        one.reply = RSP_RETRY;
        one.reply_data = 1'b0;
        one.acked = '0;
      end
      if (arb_grant[t]) begin
        arb_pass = arb_pass | one;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_r <= '0;
      cand_new_r <= 1'b0;
      cand_doomed_r <= 1'b0;
      kill_r <= 1'b0;
    end else begin
      kill_r <= cand_take && cand_doomed;
      if (cand_free) begin
        cand_valid_r <= arb_valid || i_alloc_valid;
        cand_new_r <= !arb_valid && i_alloc_valid;
        cand_doomed_r <= 1'b0;
        if (arb_valid) begin
          cand_r <= arb_pass;
        end else if (i_alloc_valid) begin
          cand_r <= '{
              kind: PASS_LOOKUP,
              trk: trk_t'(head_r),
              op: alloc_info.op,
              src: alloc_info.src,
              txn: alloc_info.txn,
              addr: alloc_info.addr,
              amo: alloc_info.amo,
              dword: alloc_info.dword,
              owner: '0,
              reply: RSP_RETRY,
              reply_data: 1'b0,
              acked: '0,
              bad_addr: alloc_info.bad_addr
          };
        end
      end else begin
        cand_new_r <= 1'b0;
        cand_doomed_r <= cand_doomed;
      end
    end
  end

  assign o_pass_valid = cand_valid_r;
  assign o_pass = cand_r;
  assign o_pass_kill = kill_r;

  always_comb begin
    flight_set = '0;
    cand_hold  = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (cand_r.trk == trk_t'(t)) begin
        flight_set[t] = cand_take && !cand_doomed;
        cand_hold[t]  = cand_valid_r && !cand_doomed_r;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Replies on RSP in
  // ---------------------------------------------------------------------
  id_t   rsp_id;
  logic  rsp_trk_ok;
  logic  rsp_expected;
  logic  rsp_is_data;
  logic  rsp_err;
  tvec_t rsp_hit;

  assign rsp_id = i_rsp_in.trk[ID_W-1:0];

  logic act_trk_ok;

  if (TRACKERS < TRK_MAX) begin : g_trk_range
    assign rsp_trk_ok = (i_rsp_in.trk < trk_t'(TRACKERS));
    assign act_trk_ok = (i_act.trk < trk_t'(TRACKERS));
  end else begin : g_trk_full
    assign rsp_trk_ok = 1'b1;
    assign act_trk_ok = 1'b1;
  end

  always_comb begin
    logic from_pending;
    from_pending = ctl_r[rsp_id].rphase && ctl_r[rsp_id].pending[i_rsp_in.src];
    case (i_rsp_in.op)
      RSP_COMP_ACK:
      rsp_expected = ctl_r[rsp_id].need.comp_ack && !ctl_r[rsp_id].cack &&
          (i_rsp_in.src == info_r[rsp_id].src);
      RSP_ACCEPTS, RSP_PUTS, RSP_EJECT, RSP_PUTX:
      rsp_expected = from_pending && (ctl_r[rsp_id].rkind == RK_OWNER);
      RSP_INV_ACK: rsp_expected = from_pending && (ctl_r[rsp_id].rkind == RK_INV);
      RSP_RECALL_ACK, RSP_RECALL_DATA:
      rsp_expected = from_pending && (ctl_r[rsp_id].rkind == RK_RECALL);
      RSP_RETRY, RSP_CRD_GRANT, RSP_DBID, RSP_WB_ACK, RSP_UPG_ACK, RSP_ERROR: rsp_expected = 1'b0;
      default: rsp_expected = 1'b0;
    endcase
    rsp_expected = rsp_expected && rsp_trk_ok && ctl_r[rsp_id].valid;
  end

  assign rsp_is_data = (i_rsp_in.op == RSP_PUTS) || (i_rsp_in.op == RSP_PUTX) ||
      (i_rsp_in.op == RSP_RECALL_DATA);
  assign rsp_err = i_rsp_in_valid && !rsp_expected;

  always_comb begin
    rsp_hit = '0;
    rsp_hit[rsp_id] = i_rsp_in_valid && rsp_expected;
  end

  // ---------------------------------------------------------------------
  // Per-tracker readiness
  // ---------------------------------------------------------------------
  tvec_t idle;
  tvec_t met;
  tvec_t comp_ready;
  tvec_t amo_ready;
  tvec_t io_ready;
  tvec_t amo_grant;
  tvec_t io_grant;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      idle[t] = ctl_r[t].valid && !ctl_r[t].blocked && !new_mask[t] && !ctl_r[t].preq &&
          !cand_hold[t] && !ctl_r[t].flight && !ctl_r[t].parked && !ctl_r[t].rphase &&
          !ctl_r[t].relook;
      // Every need but the I/O release
      met[t] = (!ctl_r[t].need.comp_ack || ctl_r[t].cack) &&
          (!ctl_r[t].need.data || ctl_r[t].full) && (!ctl_r[t].need.mem_wr || ctl_r[t].wr) &&
          (!ctl_r[t].need.alu || ctl_r[t].alu) && (!ctl_r[t].need.operand || ctl_r[t].opnd) &&
          (!ctl_r[t].fwd_need || ctl_r[t].fwd_done) && (!ctl_r[t].rsp_need || ctl_r[t].rsp_done) &&
          (!ctl_r[t].rdata || ctl_r[t].datin);
      comp_ready[t] = idle[t] && met[t] && (!ctl_r[t].need.io || ctl_r[t].io);
      io_ready[t] = idle[t] && met[t] && ctl_r[t].need.io && !ctl_r[t].io_sent;
      amo_ready[t] = ctl_r[t].valid && ctl_r[t].need.alu && !ctl_r[t].amo_sent &&
          ctl_r[t].full && ctl_r[t].opnd && !ctl_r[t].blocked && !ctl_r[t].preq &&
          !cand_hold[t] && !ctl_r[t].flight && !ctl_r[t].parked && !ctl_r[t].rphase &&
          !ctl_r[t].relook;
    end
  end

  // ---------------------------------------------------------------------
  // Look-up after a recovery. The recalled data has been written back, so
  // the slot is emptied and the request reads memory like any other. One
  // a cycle, and never beside an allocation, which clears a slot too.
  // ---------------------------------------------------------------------
  logic [TRACKERS-1:0] relook_ready;
  logic [TRACKERS-1:0] relook_pick;
  logic relook_any;
  trk_t relook_trk;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      relook_ready[t] = ctl_r[t].valid && ctl_r[t].relook && !ctl_r[t].flight &&
          !ctl_r[t].preq && !cand_hold[t] && !ctl_r[t].rphase && !ctl_r[t].parked && met[t] &&
          !i_alloc_valid;
    end
  end

  assign relook_pick = TRACKERS'(lowest_onehot(PICK_W'(relook_ready)));
  assign relook_any  = (relook_ready != '0);

  assign relook_trk  = trk_t'(lowest_index(PICK_W'(relook_ready)));

  assign o_clear_valid = relook_any;
  assign o_clear_trk   = relook_trk;

  // ---------------------------------------------------------------------
  // Completion, atomic start and I/O done, one of each a cycle
  // ---------------------------------------------------------------------
  id_t  comp_index;
  logic amo_valid;
  id_t  amo_index;
  logic io_valid;
  id_t  io_index;

  pvh_arb_rr #(
      .N(TRACKERS)
  ) u_comp_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (comp_ready),
      .i_advance(1'b1),
      .o_grant  (comp_grant),
      .o_index  (comp_index),
      .o_valid  (comp_fire)
  );

  assign comp_id = comp_index;

  pvh_arb_rr #(
      .N(TRACKERS)
  ) u_amo_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (amo_ready),
      .i_advance(1'b1),
      .o_grant  (amo_grant),
      .o_index  (amo_index),
      .o_valid  (amo_valid)
  );

  pvh_arb_rr #(
      .N(TRACKERS)
  ) u_io_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (io_ready),
      .i_advance(1'b1),
      .o_grant  (io_grant),
      .o_index  (io_index),
      .o_valid  (io_valid)
  );

  logic free_valid_r;
  trk_t free_trk_r;
  pool_e free_pool_r;
  logic free_amo_r;
  logic amo_go_valid_r;
  amo_go_t amo_go_r;
  logic io_done_valid_r;
  trk_t io_done_trk_r;
  logic io_done_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      free_trk_r <= '0;
      free_pool_r <= POOL_C0;
      free_amo_r <= 1'b0;
      amo_go_valid_r <= 1'b0;
      amo_go_r <= '0;
      io_done_valid_r <= 1'b0;
      io_done_trk_r <= '0;
      io_done_err_r <= 1'b0;
    end else begin
      free_valid_r <= comp_fire;
      free_trk_r <= trk_t'(comp_index);
      free_pool_r <= info_r[comp_index].pool;
      free_amo_r <= (info_r[comp_index].op == OP_ATOMIC);
      amo_go_valid_r <= amo_valid;
      amo_go_r <= '{
          trk: trk_t'(amo_index),
          amo: info_r[amo_index].amo,
          dword: info_r[amo_index].dword,
          src: info_r[amo_index].src,
          txn: info_r[amo_index].txn
      };
      io_done_valid_r <= io_valid;
      io_done_trk_r <= trk_t'(io_index);
      io_done_err_r <= ctl_r[io_index].error;
    end
  end

  assign o_free_valid = free_valid_r;
  assign o_free_trk = free_trk_r;
  assign o_free_pool = free_pool_r;
  assign o_free_amo = free_amo_r;
  assign o_amo_go_valid = amo_go_valid_r;
  assign o_amo_go = amo_go_r;
  assign o_io_done_valid = io_done_valid_r;
  assign o_io_done_trk = io_done_trk_r;
  assign o_io_done_err = io_done_err_r;

  // ---------------------------------------------------------------------
  // Timeouts: a shared prescaler and one tracker checked a cycle
  // ---------------------------------------------------------------------
  logic [TICK_W-1:0] presc_r;
  stamp_t tick_r;
  id_t scan_r;
  logic scan_hit;
  logic scan_log;
  tvec_t log_set;
  phase_e scan_phase;
  assign scan_hit = ctl_r[scan_r].valid && !ctl_r[scan_r].logged && (i_cfg.timeout != '0) &&
      ((tick_r - ctl_r[scan_r].stamp) >= i_cfg.timeout);
  assign scan_log = scan_hit && !rsp_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      presc_r <= '0;
      tick_r  <= '0;
      scan_r  <= '0;
    end else begin
      presc_r <= presc_r + 1'b1;
      if (presc_r == '1) begin
        tick_r <= tick_r + 1'b1;
      end
      // A timeout waits while a reply error holds the port
      if (!scan_hit || scan_log) begin
        scan_r <= next_id(scan_r);
      end
    end
  end

  always_comb begin
    log_set = '0;
    log_set[scan_r] = scan_log;
  end

  // What the tracker waits for, first unmet in this order
  always_comb begin
    if (ctl_r[scan_r].blocked) begin
      scan_phase = PH_CHAIN;
    end else if (ctl_r[scan_r].preq || cand_hold[scan_r]) begin
      scan_phase = PH_PASS;
    end else if (ctl_r[scan_r].flight) begin
      scan_phase = PH_FLIGHT;
    end else if (ctl_r[scan_r].parked) begin
      scan_phase = PH_PARKED;
    end else if (ctl_r[scan_r].rphase) begin
      scan_phase = PH_REPLIES;
    end else if (ctl_r[scan_r].relook) begin
      scan_phase = PH_RELOOK;
    end else if (ctl_r[scan_r].need.comp_ack && !ctl_r[scan_r].cack) begin
      scan_phase = PH_COMPACK;
    end else if (ctl_r[scan_r].need.data && !ctl_r[scan_r].full) begin
      scan_phase = PH_DATA;
    end else if (ctl_r[scan_r].need.operand && !ctl_r[scan_r].opnd) begin
      scan_phase = PH_OPERAND;
    end else if (ctl_r[scan_r].need.alu && !ctl_r[scan_r].alu) begin
      scan_phase = PH_ALU;
    end else if (ctl_r[scan_r].need.mem_wr && !ctl_r[scan_r].wr) begin
      scan_phase = PH_MEMWR;
    end else if ((ctl_r[scan_r].fwd_need && !ctl_r[scan_r].fwd_done) ||
                 (ctl_r[scan_r].rsp_need && !ctl_r[scan_r].rsp_done)) begin
      scan_phase = PH_JOBS;
    end else if (ctl_r[scan_r].need.io && !ctl_r[scan_r].io) begin
      scan_phase = PH_IO;
    end else begin
      scan_phase = PH_DONE;
    end
  end

  // ---------------------------------------------------------------------
  // Errors: unexpected replies first, timeouts wait a cycle
  // ---------------------------------------------------------------------
  err_evt_t err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else if (rsp_err) begin
      err_r <= '{
          valid: 1'b1,
          kind: ERR_PROTOCOL,
          addr: (rsp_trk_ok && ctl_r[rsp_id].valid) ? info_r[rsp_id].addr : '0,
          info: {i_rsp_in.op, i_rsp_in.src, 2'b00, i_rsp_in.trk}
      };
    end else if (scan_log) begin
      err_r <= '{
          valid: 1'b1,
          kind: ERR_TIMEOUT,
          addr: info_r[scan_r].addr,
          info: {info_r[scan_r].op, scan_phase, 2'b00, trk_t'(scan_r)}
      };
    end else begin
      err_r <= '0;
    end
  end

  assign o_err = err_r;

  // ---------------------------------------------------------------------
  // Tracker state
  // ---------------------------------------------------------------------
  logic act_park_wake;

  set_idx_t install_set;
  set_idx_t way_free_set;

  assign install_set = i_install_set[SET_W-1:0];
  assign way_free_set = i_way_free_set[SET_W-1:0];
  assign act_park_wake = park_wake(
      i_act.park_on,
      i_act.park_set[SET_W-1:0],
      i_act.park_way,
      i_install_valid,
      install_set,
      i_install_way,
      i_way_free_valid,
      way_free_set,
      i_vcrd_free
  );

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      ctl_t c;
      logic act_hit;
      c = ctl_r[t];
      act_hit = i_act.valid && (i_act.trk == trk_t'(t));

      if (i_alloc_valid && (head_r == id_t'(t))) begin
        // New tracker, its first lookup either bypasses into the candidate
        // or waits for the arbiter
        c = '0;
        c.valid = 1'b1;
        c.tail = 1'b1;
        c.preq = !cand_bypass;
        c.pkind = PASS_LOOKUP;
        c.need.io = is_io_op(i_alloc.op);
        c.stamp = tick_r;
      end else if (c.valid) begin
        // Chain link and wake-up
        if (new_mask[t] && link) begin
          c.blocked = 1'b1;
          c.pred = link_id;
          c.preq = 1'b0;
        end
        if (cam_hit[t] && link) begin
          c.tail = 1'b0;
        end
        if (c.blocked && comp_fire && (c.pred == comp_id)) begin
          c.blocked = 1'b0;
          c.preq = 1'b1;
          c.pkind = PASS_LOOKUP;
        end

        // Pass request taken by the candidate, pass taken by D0
        if (arb_grant[t] && cand_free) begin
          c.preq = 1'b0;
        end
        if (flight_set[t]) begin
          c.flight = 1'b1;
        end

        // Sticky events
        c.full = c.full | i_evt_full[t];
        c.wr = c.wr | i_evt_wr[t];
        c.alu = c.alu | i_evt_alu[t];
        c.io = c.io | i_evt_io[t];
        c.opnd = c.opnd | i_evt_operand[t];
        c.datin = c.datin | i_evt_dat_in[t];
        c.fwd_done = c.fwd_done | i_evt_fwd[t];
        c.rsp_done = c.rsp_done | i_evt_rsp[t];

        // Replies
        if (rsp_hit[t]) begin
          if (i_rsp_in.op == RSP_COMP_ACK) begin
            c.cack = 1'b1;
          end else begin
            c.pending[i_rsp_in.src] = 1'b0;
            c.acked[i_rsp_in.src]   = 1'b1;
            if (i_rsp_in.op != RSP_INV_ACK && (rsp_is_data || !c.rdata)) begin
              c.owner = i_rsp_in.src;
              c.reply = i_rsp_in.op;
            end
            c.rdata = c.rdata | rsp_is_data;
          end
        end

        // D3 decision
        if (act_hit) begin
          c.flight = 1'b0;
          if (i_act.replay) begin
            c.preq = 1'b1;
          end else if (i_act.park) begin
            c.park_on = i_act.park_on;
            c.park_set = i_act.park_set[SET_W-1:0];
            c.park_way = i_act.park_way;
            // A wake-up in the decision's own cycle is not missed
            c.parked = !act_park_wake;
            c.preq = act_park_wake;
          end else begin
            c.need  = c.need | i_act.need;
            c.error = c.error | i_act.error;
            // An event in the decision's cycle belongs to the new job
            if (i_act.fwd_valid) begin
              c.fwd_need = 1'b1;
              c.fwd_done = i_evt_fwd[t];
            end
            if (i_act.rsp_valid) begin
              c.rsp_need = 1'b1;
              c.rsp_done = i_evt_rsp[t];
            end
            if (i_act.need.replies || i_act.recover) begin
              c.rphase  = 1'b1;
              c.pending = i_act.reply_from & AGENT_MASK;
              c.acked   = '0;
              c.owner   = '0;
              c.reply   = RSP_RETRY;
              c.rdata   = 1'b0;
              c.recover = i_act.recover;
              if (i_act.recover || (i_act.fwd_op == FWD_RECALL)) begin
                c.rkind = RK_RECALL;
              end else if (i_act.fwd_op == FWD_INV) begin
                c.rkind = RK_INV;
              end else begin
                c.rkind = RK_OWNER;
              end
            end
            if (c.pkind == PASS_RECOVER) begin
              c.relook = (info_r[t].op != OP_RECOVER);
            end
          end
        end

        // Parked pass woken
        if (c.parked && !act_hit && park_wake(
                c.park_on,
                c.park_set,
                c.park_way,
                i_install_valid,
                install_set,
                i_install_way,
                i_way_free_valid,
                way_free_set,
                i_vcrd_free
            )) begin
          c.parked = 1'b0;
          c.preq   = 1'b1;
        end

        // Every expected reply in
        if (c.rphase && (c.pending == '0) && !c.flight && !c.preq) begin
          c.rphase = 1'b0;
          c.preq = 1'b1;
          c.pkind = c.recover ? PASS_RECOVER : PASS_RESOLVE;
          c.recover = 1'b0;
        end

        // Recovery finished, look up the original operation again. Its
        // own memory write is a new need.
        if (relook_pick[t]) begin
          c.relook = 1'b0;
          c.preq = 1'b1;
          c.pkind = PASS_LOOKUP;
          c.need.mem_wr = 1'b0;
          c.wr = 1'b0;
        end

        // Start of the atomic and end of the I/O operation
        if (amo_grant[t]) begin
          c.amo_sent = 1'b1;
        end
        if (io_grant[t]) begin
          c.io_sent = 1'b1;
        end
        if (log_set[t]) begin
          c.logged = 1'b1;
        end

        if (comp_grant[t]) begin
          c = '0;
        end
      end
      ctl_nxt[t] = c;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        ctl_r[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        ctl_r[t] <= ctl_nxt[t];
      end
    end
  end

  // ---------------------------------------------------------------------
  // DATA in accepted while owner or recall replies are due, after a reply
  // that carried data, while the slot waits for a line, and for the
  // write-back of a PUTX
  // ---------------------------------------------------------------------
  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      o_dat_expect[t] = ctl_r[t].valid &&
          ((ctl_r[t].rphase && (ctl_r[t].rkind != RK_INV)) || ctl_r[t].rdata ||
           (ctl_r[t].need.data && !ctl_r[t].full) ||
           ((info_r[t].op == OP_PUTX) && ctl_r[t].need.mem_wr && !ctl_r[t].full));
    end
  end

  // Fields other units use
  logic unused_in;
  assign unused_in = ^{
          i_alloc.qos,
          i_cfg,
          i_act,
          i_rsp_in.dst,
          i_rsp_in.txn,
          i_rsp_in.qos,
          i_rsp_in.amo,
          i_rsp_in.acks,
          i_install_set,
          i_way_free_set,
          arb_index
      };

  assign o_err_cnt = err_count_one(o_err.valid, o_err.kind);

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  tvec_t blocked_v;
  tvec_t flight_v;
  tvec_t line_peers;
  logic [$clog2(TRACKERS+1)-1:0] free_count;
  logic [$clog2(TRACKERS+1)-1:0] valid_count;

  always_comb begin
    free_count  = fl_cnt_r + ($clog2(TRACKERS + 1))'(head_valid_r);
    valid_count = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      blocked_v[t] = ctl_r[t].blocked;
      flight_v[t] = ctl_r[t].flight;
      valid_count = valid_count + ($clog2(TRACKERS + 1))'(ctl_r[t].valid);
      line_peers[t] = new_valid_r && ctl_r[t].valid && !new_mask[t] && !comp_grant[t] &&
          (info_r[t].addr == new_addr_r);
    end
  end

  // Handshakes
  a_pass_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid && !i_pass_ready |=> o_pass_valid && $stable(
      o_pass
  ));
  a_alloc_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> o_alloc_avail);
  a_kill_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass_kill |-> $past(
      o_pass_valid && i_pass_ready
  ));
  a_act_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act.valid |-> act_trk_ok && flight_v[i_act.trk[ID_W-1:0]]);

  // No double allocation, and the free list accounts for every tracker
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !valid_v[head_r]);
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count + valid_count == ($clog2(
      TRACKERS + 1
  ))'(TRACKERS));
  a_comp_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (comp_grant & ~valid_v) == '0);

  // One tracker per line active: a new tracker has one tail to link to, and
  // when it links to none, no other tracker holds its line
  a_one_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cam_hit));
  a_one_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      new_valid_r && !link |-> line_peers == '0);

  // Chain integrity
  for (genvar t = 0; t < TRACKERS; t++) begin : g_chain_asserts
    a_pred_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ctl_r[t].valid && ctl_r[t].blocked |->
        valid_v[ctl_r[t].pred] && !tail_v[ctl_r[t].pred] &&
        (info_r[ctl_r[t].pred].addr == info_r[t].addr));
    a_blocked_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ctl_r[t].blocked |-> !ctl_r[t].preq && !ctl_r[t].flight && !ctl_r[t].parked);
    a_one_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {ctl_r[t].preq, cand_hold[t], ctl_r[t].flight, ctl_r[t].parked}
    ));
  end
  a_one_successor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) comp_fire |-> $onehot0(
      blocked_v & chain_succ(comp_id)
  ));

  function automatic tvec_t chain_succ(id_t id);
    tvec_t v;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      v[t] = ctl_r[t].valid && (ctl_r[t].pred == id);
    end
    return v;
  endfunction
`endif

endmodule
