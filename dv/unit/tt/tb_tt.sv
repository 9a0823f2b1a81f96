// Unit testbench of pvh_tt: a random directory pipeline, agents and data
// units around the trackers, checked cycle by cycle against a model of the
// allocation, chaining, pass, reply, completion and timeout rules. The
// testbench plays the intake: a pick takes the free head, and the
// allocation register drives the trackers in the next cycle. Stashing I/O
// writes get the target's STASH_KEPT or STASH_DROPPED or a cancel from the
// data buffer, and stray stash replies from wrong agents and for wrong
// trackers. At 64 agents the decisions follow the coarse sharer vector:
// invalidations go to every agent of whole groups of four, the requester of
// an atomic among them, and a recovery waits for all 64 agents.
module tb_tt;
  import pvh_pkg::*;

  parameter int unsigned AGENTS = 16;
  parameter int unsigned TRACKERS = 64;
  parameter int unsigned SETS = 128;

  localparam int unsigned PRESCALE = 256;
  localparam int unsigned N_GOOD = 8;
  localparam int unsigned N_LINES = N_GOOD + 3;
  localparam int RK_OWNER = 0;
  localparam int RK_INV = 1;
  localparam int RK_RECALL = 2;

  // Every agent of the build, and the sharer groups of a 64-agent build
  localparam agent_vec_t ALL_AGENTS = agent_vec_t'((65'd1 << AGENTS) - 1);
  localparam bit COARSE = (AGENTS > 16);
  localparam int unsigned GROUPS = AGENTS / 4;

  // -----------------------------------------------------------------------
  // Design
  // -----------------------------------------------------------------------
  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic pick;
  trk_req_t pick_req;
  logic alloc_valid;
  trk_req_t alloc;
  trk_t alloc_tracker;
  trk_t alloc_trk;
  logic alloc_avail;
  logic free_valid;
  trk_t free_trk;
  pool_e free_pool;
  logic free_amo;
  logic pass_valid;
  logic pass_ready;
  pass_t pass;
  logic pass_kill;
  logic pass_bad;
  act_t act;
  logic install_valid;
  set_t install_set;
  way_t install_way;
  logic way_free_valid;
  set_t way_free_set;
  logic vcrd_free;
  logic rsp_in_valid;
  rsp_msg_t rsp_in;
  logic [TRACKERS-1:0] evt_full;
  logic [TRACKERS-1:0] evt_wr;
  logic [TRACKERS-1:0] evt_fwd;
  logic [TRACKERS-1:0] evt_rsp;
  logic [TRACKERS-1:0] evt_operand;
  logic [TRACKERS-1:0] evt_alu;
  logic [TRACKERS-1:0] evt_io;
  logic [TRACKERS-1:0] evt_dat_in;
  logic [TRACKERS-1:0] evt_dat_beat;
  agent_t dat_beat_src;
  logic [TRACKERS-1:0] evt_stash_cancel;
  logic stash_kept;
  logic stash_dropped;
  logic [TRACKERS-1:0] dat_expect;
  logic beat_drop;
  logic [TRACKERS-1:0] opnd_expect;
  logic amo_go_valid;
  amo_go_t amo_go;
  logic io_done_valid;
  trk_t io_done_trk;
  logic io_done_err;
  logic clear_valid;
  logic keep_valid;
  trk_t clear_trk;
  err_evt_t err;
  err_cnt_t err_cnt;

  pvh_tt #(
    .AGENTS  (AGENTS),
    .TRACKERS(TRACKERS),
    .SETS    (SETS)
  ) dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_cfg           (cfg),
    .i_pick          (pick),
    .o_alloc_trk     (alloc_trk),
    .o_alloc_avail   (alloc_avail),
    .i_alloc_valid   (alloc_valid),
    .i_alloc         (alloc),
    .i_alloc_tracker (alloc_tracker),
    .o_free_valid    (free_valid),
    .o_free_trk      (free_trk),
    .o_free_pool     (free_pool),
    .o_free_amo      (free_amo),
    .o_pass_valid    (pass_valid),
    .i_pass_ready    (pass_ready),
    .o_pass          (pass),
    .o_pass_kill     (pass_kill),
    .o_pass_bad      (pass_bad),
    .i_act           (act),
    .i_install_valid (install_valid),
    .i_install_set   (install_set),
    .i_install_way   (install_way),
    .i_way_free_valid(way_free_valid),
    .i_way_free_set  (way_free_set),
    .i_vcrd_free     (vcrd_free),
    .i_rsp_in_valid  (rsp_in_valid),
    .i_rsp_in        (rsp_in),
    .i_evt_full      (evt_full),
    .i_evt_wr        (evt_wr),
    .i_evt_fwd       (evt_fwd),
    .i_evt_rsp       (evt_rsp),
    .i_evt_operand   (evt_operand),
    .i_evt_alu       (evt_alu),
    .i_evt_io        (evt_io),
    .i_evt_dat_in    (evt_dat_in),
    .i_evt_dat_beat  (evt_dat_beat),
    .i_dat_beat_src  (dat_beat_src),
    .i_evt_stash_cancel(evt_stash_cancel),
    .o_dat_expect    (dat_expect),
    .o_beat_drop     (beat_drop),
    .o_opnd_expect   (opnd_expect),
    .o_amo_go_valid  (amo_go_valid),
    .o_amo_go        (amo_go),
    .o_io_done_valid (io_done_valid),
    .o_io_done_trk   (io_done_trk),
    .o_io_done_err   (io_done_err),
    .o_stash_kept    (stash_kept),
    .o_stash_dropped (stash_dropped),
    .o_clear_valid   (clear_valid),
    .o_keep_valid    (keep_valid),
    .o_clear_trk     (clear_trk),
    .o_err           (err),
    .o_err_cnt       (err_cnt)
  );

  // The free leaves with the completion grant, a cycle before the grant
  // clears the tracker, so the model takes it a cycle later, with the clear
  logic free_seen;
  trk_t free_seen_trk;
  pool_e free_seen_pool;
  logic free_seen_amo;

  always_ff @(posedge clk) begin
    free_seen      <= rst_n && free_valid;
    free_seen_trk  <= free_trk;
    free_seen_pool <= free_pool;
    free_seen_amo  <= free_amo;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 25) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  // -----------------------------------------------------------------------
  // Model of the trackers
  // -----------------------------------------------------------------------
  typedef struct {
    bit          live;
    longint      alloc_cycle;
    logic [3:0]  op;
    agent_t      src;
    txn_t        txn;
    line_addr_t  addr;
    logic [2:0]  amo;
    dword_idx_t  dword;
    logic [2:0]  pool;
    bit          bad;
    bit          determined;
    bit          wait_pred;
    bit          doomed;         // its first lookup will still be taken, then killed
    bit          first_open;     // first lookup not yet taken
    bit          due;
    logic [1:0]  due_kind;
    longint      due_from;
    bit          flight;
    logic [1:0]  flight_kind;
    bit          parked;
    bit          ahead;          // line read ahead into the slot, held or on its way
    bit          ahead_wait;     // woken, its replay waits for that line
    logic [1:0]  park_on;
    int          park_set;
    int          park_way;
    need_t       need;
    bit          cack;
    bit          full;
    bit          wr;
    bit          alu;
    bit          io;
    bit          opnd;
    bit          datin;
    bit          low_any;        // a beat 0 is in, from any agent
    agent_vec_t  beat_from;      // agents with a WB_DATA beat in this reply phase
    agent_vec_t  beat_low;       // agents whose beat 0 is in
    agent_vec_t  low_owed;       // agents whose beat 1 came ahead of their beat 0
    bit          fwd_need;
    bit          fwd_done;
    bit          rsp_need;
    bit          rsp_done;
    bit          error;
    bit          amo_sent;
    bit          io_sent;
    bit          rphase;
    int          rkind;
    agent_vec_t  pending;
    bit          recover;
    bit          relook;
    bit          rdata;
    agent_t      owner;
    logic [3:0]  reply;
    bit          io_answered;    // an I/O read's forward answered in this reply phase
    agent_t      io_from;        // and the agent that answered it
    stash_hint_t hint;
    bit          stash_reply;    // STASH_KEPT, STASH_DROPPED or a cancel taken
    bit          stash_drop;     // the RESOLVE after a drop is owed
    bit          stash_wr_late;  // stash settled before the memory write hand-off
    bit          counted;        // timed out and counted
    longint      stamp;
    longint      ready_for;      // cycles it could have completed
    longint      amo_for;
    longint      io_for;         // cycles it could have released its I/O operation
  } mtrk_t;

  mtrk_t m[TRACKERS];
  agent_vec_t beat_before[TRACKERS];  // beat_from before this cycle's beat
  int beat_last[TRACKERS];  // agent of the latest beat, as the trackers keep it
  int beat_last_before[TRACKERS];

  // Readiness at the start of a cycle
  bit s_comp[TRACKERS];
  bit s_amo[TRACKERS];
  bit s_io[TRACKERS];
  bit s_met[TRACKERS];
  bit p_comp[TRACKERS];
  bit p_amo[TRACKERS];
  bit p_io[TRACKERS];

  bit stash_drop_before[TRACKERS];  // stash_drop at the start of the cycle

  longint rst_cycle = 0;
  bit exp_rsp_err = 0;
  bit exp_to_stash = 0;  // the recorded tracker waits for its stash alone
  bit exp_kept_r = 0;  // stash replies accepted last cycle, reported now
  bit exp_dropped_r = 0;
  line_addr_t exp_rsp_addr = '0;
  // A reply error's record follows its count by a cycle
  bit exp_rsp_rec = 0;
  line_addr_t exp_rsp_rec_addr = '0;
  bit exp_kill = 0;
  // A WB_DATA beat that came with a clean reply for its tracker last cycle,
  // and whether the two came from one agent
  int beat_with_reply = -1;
  int beat_with_kind = 0;
  int beat_with_src = 0;
  bit beat_with_same = 0;
  // Timeouts: one group of trackers read a cycle and checked in the next,
  // counted a cycle later, the lowest of them recorded a cycle after that
  localparam int unsigned TO_GROUP = (TRACKERS < 8) ? TRACKERS : 8;
  localparam int unsigned TO_GROUPS = TRACKERS / TO_GROUP;
  int exp_to_count = 0;
  int to_pend = -1;
  int exp_to_rec = -1;
  int first_take = -1;
  bit exp_bypass = 0;
  bit exp_no_bypass = 0;
  int exp_bypass_trk = 0;
  // Sets of the passes taken one and two cycles ago that D1 did not kill
  bit took_v[2];
  int took_set[2];
  int first_presented                                                                [TRACKERS];
  bit exp_pass_bad = 0;
  int direct_take = -1;

  // Coverage
  int n_alloc = 0;
  int n_chain = 0;
  int n_same_cycle = 0;
  int n_kill = 0;
  int n_doomed = 0;
  int n_bypass = 0;
  int n_direct = 0;
  int n_new_busy = 0;  // new lookups kept out of the candidate by a busy set
  int n_back_to_back = 0;
  int n_bad_alone = 0;
  int n_park = 0;
  int n_park_same = 0;
  int n_replay = 0;
  int n_recover = 0;
  int n_resolve = 0;
  int n_free = 0;
  int n_amo = 0;
  int n_io = 0;
  int n_rsp_err = 0;
  int n_ahead = 0;
  int n_ahead_used = 0;
  int n_ahead_drop = 0;
  int n_ahead_waited = 0;
  int n_timeout = 0;
  int n_timeout_count = 0;
  int n_timeout_multi = 0;
  int n_relook = 0;
  int n_relook_kept = 0;  // of an I/O write, whose slot keeps its bytes
  int n_bad = 0;
  int n_late_owner_one = 0;   // clean reply taken as data, by forward and beats in
  int n_late_owner_both = 0;
  int n_late_recall_one = 0;
  int n_late_recall_both = 0;
  int n_io_data_clean = 0;
  int n_beat_drop_owner = 0;  // beat beside the clean reply that ended the wait, dropped
  int n_beat_drop_recall = 0;
  int n_beat_drop_owed = 0;  // dropped while other agents still owe the tracker data
  int n_beat_with_kept = 0;  // beat beside a clean reply that the tracker still takes
  int n_stash_final = 0;  // final passes that stash
  int n_stash_kept = 0;
  int n_stash_dropped = 0;
  int n_stash_cancel = 0;
  int n_stash_wrong_agent = 0;  // stash reply from an agent that is not the target
  int n_stash_not_waiting = 0;  // stash reply to a live tracker that waits for none
  int n_stash_wrong_trk = 0;  // stash reply to a free or absent tracker
  int n_stash_second = 0;  // a second stash reply from the target
  int n_io_before_stash = 0;  // I/O release while the stash reply is awaited
  int n_io_during_drop = 0;  // I/O release while the RESOLVE of a drop is owed
  int n_stash_wr_late_kept = 0;  // completion held by the memory write, kept
  int n_stash_wr_late_dropped = 0;  // and dropped
  int n_stash_reply_last = 0;  // completion held by the reply after the memory write
  int n_stash_chain = 0;  // a chained request woken by a stash tracker's completion
  int n_phase14 = 0;
  int n_recover_all = 0;  // RECOVER passes after a reply from every agent
  int n_group_inv = 0;  // home INV to every agent of several groups
  int n_inv_requester = 0;  // INV_ACK of an atomic's own requester taken

  string goal_names[$];
  int goal_hits[$];

  function automatic void goal(string name, int hits);
    goal_names.push_back(name);
    goal_hits.push_back(hits);
  endfunction

  function automatic longint tick_at(longint c);
    return (c - rst_cycle) / longint'(PRESCALE);
  endfunction

  function automatic bit parity39(longint unsigned v);
    bit p;
    p = 0;
    for (int i = 0; i < 39; i++) p ^= v[i];
    return p;
  endfunction

  function automatic bit [2:0] hash_of(longint unsigned idx);
    return cfg.slice ^ {parity39(idx & 64'(cfg.hash2)), parity39(idx & 64'(cfg.hash1)),
                        parity39(idx & 64'(cfg.hash0))};
  endfunction

  // A line of another slice, past the directory or inside its carve-out
  function automatic bit model_bad(line_addr_t a);
    longint unsigned idx;
    longint unsigned mem;
    longint unsigned base;
    bit [2:0] want;
    idx  = longint'(a) >> 3;
    want = hash_of(idx);
    if (a[2:0] != want) return 1;
    if ((idx >> 4) >= longint'(cfg.dir_blocks)) return 1;
    mem  = idx * 64;
    base = longint'(cfg.dir_base);
    return (mem >= base) && (mem < base + longint'(cfg.dir_blocks) * 64);
  endfunction

  // Set of a line in the directory cache, the low bits of its block index
  function automatic int set_of(line_addr_t a);
    return int'((longint'(a) >> (HASH_W + ENT_IDX_W)) % longint'(SETS));
  endfunction

  // The data of a reply is in once a beat 0 and a beat 1 are, in either
  // order. Where several agents send beats for one tracker, these need not
  // be the same agent's.
  function automatic bit data_in(int k);
    return m[k].datin && m[k].low_any;
  endfunction

  function automatic bit met_of(int k);
    return (!m[k].need.comp_ack || m[k].cack) && (!m[k].need.data || m[k].full) &&
        (!m[k].need.mem_wr || m[k].wr) && (!m[k].need.alu || m[k].alu) &&
        (!m[k].need.operand || m[k].opnd) && (!m[k].fwd_need || m[k].fwd_done) &&
        (!m[k].rsp_need || m[k].rsp_done) && (!m[k].rdata || data_in(k));
  endfunction

  function automatic bit quiet(int k);
    return m[k].live && !m[k].wait_pred && !m[k].due && !m[k].flight && !m[k].parked &&
        !m[k].ahead_wait && !m[k].rphase && !m[k].relook && (m[k].alloc_cycle != cycle - 1);
  endfunction

  // The I/O port gets its result once every need but the stash is met, so
  // it does not wait for the RESOLVE after a drop either
  function automatic bit quiet_io(int k);
    return m[k].live && !m[k].wait_pred && !m[k].rphase && !m[k].relook &&
        (m[k].alloc_cycle != cycle - 1) &&
        (m[k].stash_drop || (!m[k].due && !m[k].flight && !m[k].parked && !m[k].ahead_wait));
  endfunction

  // The stash reply is in, and after a drop its RESOLVE has left D3
  function automatic bit stash_met(int k);
    return !m[k].need.stash || (m[k].stash_reply && !m[k].stash_drop);
  endfunction

  function automatic bit stash_waits(int k);
    return m[k].live && m[k].need.stash && !m[k].stash_reply;
  endfunction

  // Timeout phase 14: nothing before it in the phase list is outstanding,
  // and the stash reply is not in
  function automatic bit phase14(int k);
    bit no_pass;
    bit needs_met;
    no_pass = !m[k].wait_pred && !m[k].due && !m[k].flight && !m[k].parked && !m[k].rphase &&
        !m[k].relook;
    needs_met = (!m[k].need.comp_ack || m[k].cack) && (!m[k].need.data || m[k].full) &&
        (!m[k].need.operand || m[k].opnd) && (!m[k].need.alu || m[k].alu) &&
        (!m[k].need.mem_wr || m[k].wr) && (!m[k].fwd_need || m[k].fwd_done) &&
        (!m[k].rsp_need || m[k].rsp_done) && (!m[k].need.io || m[k].io);
    return stash_waits(k) && no_pass && needs_met;
  endfunction

  function automatic int line_head(line_addr_t a);
    int best;
    best = -1;
    for (int k = 0; k < TRACKERS; k++) begin
      if (m[k].live && !m[k].bad && m[k].addr == a &&
          (best < 0 || m[k].alloc_cycle < m[best].alloc_cycle)) begin
        best = k;
      end
    end
    return best;
  endfunction

  // A tracker with a bad address is never a tail, so it stands alone
  function automatic bit at_head(int k);
    return m[k].bad || line_head(m[k].addr) == k;
  endfunction

  function automatic void set_due(int k, pass_kind_e kind, longint from);
    m[k].due = 1;
    m[k].due_kind = kind;
    m[k].due_from = from;
  endfunction

  // The stash need is met: kept, or the RESOLVE after a drop has left D3.
  // A memory write not yet handed over then holds the completion.
  function automatic void stash_settled(int k);
    if (m[k].need.mem_wr && !m[k].wr) m[k].stash_wr_late = 1;
  endfunction

  // STASH_DROPPED or a cancel asks for the RESOLVE that writes I, which
  // carries no data
  function automatic void stash_lost(int k, longint t);
    m[k].stash_reply = 1;
    m[k].stash_drop = 1;
    m[k].reply = RSP_STASH_DROPPED;
    m[k].rdata = 0;
    set_due(k, PASS_RESOLVE, t + 1);
  endfunction

  function automatic bit wake_hit(int k, bit inst_v, int inst_s, int inst_w, bit wf_v, int wf_s,
                                  bit vc);
    case (m[k].park_on)
      PARK_FILL: return inst_v && inst_s == m[k].park_set && inst_w == m[k].park_way;
      PARK_WAY:  return wf_v && wf_s == m[k].park_set;
      PARK_VCRD: return vc;
      default:   return 0;
    endcase
  endfunction

  function automatic bit rsp_expected(rsp_msg_t r);
    int k;
    bit from_pending;
    k = int'(r.trk);
    if (k >= TRACKERS || !m[k].live) return 0;
    from_pending = m[k].rphase && int'(r.src) < AGENTS && m[k].pending[r.src];
    case (r.op)
      RSP_COMP_ACK: return m[k].need.comp_ack && !m[k].cack && r.src == m[k].src;
      RSP_ACCEPTS, RSP_PUTS, RSP_EJECT, RSP_PUTX: return from_pending && m[k].rkind == RK_OWNER;
      RSP_INV_ACK: return from_pending && m[k].rkind == RK_INV;
      RSP_RECALL_ACK, RSP_RECALL_DATA: return from_pending && m[k].rkind == RK_RECALL;
      RSP_STASH_KEPT, RSP_STASH_DROPPED:
      return stash_waits(k) && int'(m[k].hint.target) == int'(r.src);
      default: return 0;
    endcase
  endfunction

  function automatic void model_reset();
    for (int k = 0; k < TRACKERS; k++) begin
      m[k] = '{default: 0};
      p_comp[k] = 0;
      p_amo[k] = 0;
      p_io[k] = 0;
      first_presented[k] = 0;
      stash_drop_before[k] = 0;
    end
    exp_to_stash = 0;
    exp_kept_r = 0;
    exp_dropped_r = 0;
    exp_rsp_err = 0;
    exp_rsp_rec = 0;
    exp_kill = 0;
    exp_bypass = 0;
    exp_no_bypass = 0;
    took_v = '{0, 0};
    exp_pass_bad = 0;
    direct_take = -1;
    exp_to_count = 0;
    to_pend = -1;
    exp_to_rec = -1;
    beat_with_reply = -1;
  endfunction

  // Trackers that take WB_DATA from agent src: src still owes an owner or
  // recall reply, src's reply carried data, src answered the forward of an
  // I/O read whose slot waits for its line, or src wrote back a PUTX
  function automatic bit takes_data(int k, int src);
    return m[k].live && ((m[k].rphase && m[k].rkind != RK_INV && m[k].pending[src]) ||
        (m[k].rdata && int'(m[k].owner) == src) ||
        (m[k].op == OP_IO_READ && m[k].need.data && !m[k].full && m[k].io_answered &&
         int'(m[k].io_from) == src) ||
        (m[k].op == OP_PUTX && m[k].need.mem_wr && !m[k].full && int'(m[k].src) == src));
  endfunction

  function automatic bit takes_any_data(int k);
    for (int a = 0; a < AGENTS; a++) if (takes_data(k, a)) return 1;
    return 0;
  endfunction

  // -----------------------------------------------------------------------
  // Environment: pipeline, agents and data units
  // -----------------------------------------------------------------------
  typedef enum int {
    EV_FULL,
    EV_WR,
    EV_FWD,
    EV_RSP,
    EV_OPND,
    EV_ALU,
    EV_IO,
    EV_INSTALL,
    EV_WAYFREE,
    EV_VCRD,
    EV_CANCEL
  } ev_kind_e;

  typedef struct {
    longint   at;
    ev_kind_e kind;
    int       trk;
    int       a;
    int       b;
  } ev_t;

  typedef struct {
    longint   at;
    rsp_msg_t msg;
    bit       with_beat;  // goes out in the cycle of its agent's first beat
  } rsp_ev_t;

  typedef struct {
    longint at;
    pass_t  p;
    longint taken;
  } pipe_t;

  // WB_DATA beats, one a cycle on DATA in
  typedef struct {
    longint at;
    int     trk;
    int     src;
    bit     last;
    bit     with_rsp;  // held for the cycle of its agent's clean reply
    bit     overtake;  // beat 1 sent ahead of beat 0
  } beat_ev_t;

  ev_t ev_q[$];
  rsp_ev_t rsp_q[$];
  rsp_ev_t second_q[$];  // second stash replies from the target
  beat_ev_t beat_q[$];
  pipe_t pipe_q[$];

  line_addr_t lines[N_LINES];
  bit w_full[TRACKERS];
  bit w_opnd[TRACKERS];
  bit w_cack[TRACKERS];
  bit w_recovered[TRACKERS];
  agent_vec_t w_beats[TRACKERS];
  bit gen_on = 1;
  int alloc_pct = 40;
  int same_pct = 8;
  int ready_pct = 80;
  bit pick_held = 0;
  trk_req_t pick_req_held = '0;
  trk_t pick_trk_held = '0;
  line_addr_t last_addr = '0;
  int bad_rsp_pct = 2;
  int overtake_pct = 0;

  bit rst_n_want = 0;
  // Cycles out of reset, up to the three that the unit's copies of the
  // configuration take to settle. The intake picks nothing before, as the
  // home is still disabled then.
  int unsigned out_of_reset = 0;

  function automatic void env_reset();
    ev_q.delete();
    rsp_q.delete();
    second_q.delete();
    beat_q.delete();
    pipe_q.delete();
    for (int k = 0; k < TRACKERS; k++) begin
      w_full[k] = 0;
      w_opnd[k] = 0;
      w_cack[k] = 0;
      w_recovered[k] = 0;
      w_beats[k] = '0;
    end
  endfunction

  function automatic void sched(longint at, ev_kind_e kind, int trk, int a = 0, int b = 0);
    ev_q.push_back('{at: at, kind: kind, trk: trk, a: a, b: b});
  endfunction

  // The first WB_DATA beat of an agent is still to come, or comes now
  function automatic bit first_beat_pending(int trk, int src);
    if (trk >= TRACKERS) return 0;
    if (evt_dat_beat[trk] && int'(dat_beat_src) == src && !m[trk].beat_from[src]) return 1;
    foreach (beat_q[i]) begin
      if (beat_q[i].trk == trk && beat_q[i].src == src && !beat_q[i].last) return 1;
    end
    return 0;
  endfunction

  // Clean replies planned between their agent's beats
  int n_bad_between = 0;

  // The held first beat of a reply that goes out with it, or -1
  function automatic int held_beat(int trk, int src);
    foreach (beat_q[i]) begin
      if (beat_q[i].trk == trk && beat_q[i].src == src && beat_q[i].with_rsp) return i;
    end
    return -1;
  endfunction

  function automatic void sched_rsp(longint at, rsp_op_e op, int src, int trk,
                                   bit with_beat = 0);
    rsp_msg_t r;
    r = '0;
    r.op = op;
    r.src = agent_t'(src);
    r.trk = trk_t'(trk);
    rsp_q.push_back('{at: at, msg: r, with_beat: with_beat});
  endfunction

  // Beat 0 goes first. With +overtake=PCT that share of the data replies
  // send beat 1 ahead of beat 0, which no agent rule forbids. The tracker
  // must then wait for beat 0, and data_in flags one that does not.
  function automatic void sched_beats(longint first, longint second, int src, int trk,
                                      bit with_rsp = 0, bit data_reply = 0);
    bit swap;
    swap = data_reply && !with_rsp && ($urandom_range(99) < overtake_pct);
    beat_q.push_back('{at: swap ? second : first, trk: trk, src: src, last: 0, with_rsp: with_rsp,
                       overtake: 0});
    beat_q.push_back('{at: swap ? first : second, trk: trk, src: src, last: 1, with_rsp: 0,
                       overtake: swap});
    w_beats[trk][src] = 1;
  endfunction

  // Beat 0 of the same agent and tracker is still to be sent
  function automatic bit low_queued(int i);
    foreach (beat_q[j]) begin
      if (beat_q[j].trk == beat_q[i].trk && beat_q[j].src == beat_q[i].src && !beat_q[j].last)
        return 1;
    end
    return 0;
  endfunction

  // A planned beat on DATA in, with the events the top raises for it
  bit beat_on;
  bit stray_on;
  int n_stray_not_owed = 0;  // stray beats beside a reply phase that the agent owes nothing
  int n_stray_not_owner = 0;  // and beside a data reply's beats from another agent
  int n_beat_refused = 0;  // planned beats whose agent owes the tracker no data by then
  int n_beat_overtake = 0;  // beat 1 taken ahead of its agent's beat 0
  int n_low_other = 0;  // completions on another agent's beat 0 while the owner's was owed

  function automatic void drive_beat(int i);
    int k;
    k = beat_q[i].trk;
    beat_on = 1;
    dat_beat_src = agent_t'(beat_q[i].src);
    if (takes_data(k, beat_q[i].src)) begin
      evt_dat_beat[k] = 1;
      evt_dat_in[k] = beat_q[i].last;
    end else begin
      n_beat_refused++;
    end
  endfunction

  function automatic void drop_beats(int trk);
    for (int i = 0; i < beat_q.size(); i++) begin
      if (beat_q[i].trk == trk) begin
        beat_q.delete(i);
        i--;
      end
    end
  endfunction

  function automatic agent_vec_t some_agents(int max_n);
    agent_vec_t v;
    int n;
    v = '0;
    n = $urandom_range(max_n, 1);
    for (int i = 0; i < n; i++) v[$urandom_range(AGENTS-1)] = 1;
    return v;
  endfunction

  // Every agent of some groups of four, now and then of all of them, and
  // for an atomic the requester's group now and then
  function automatic agent_vec_t some_groups(int max_n, int req);
    agent_vec_t v;
    int n;
    v = '0;
    if ($urandom_range(99) < 10) return ALL_AGENTS;
    n = $urandom_range(max_n, 1);
    for (int i = 0; i < n; i++) begin
      int g;
      g = $urandom_range(GROUPS - 1);
      for (int a = 4 * g; a < 4 * g + 4; a++) v[a] = 1;
    end
    if (req >= 0 && $urandom_range(1) == 0) begin
      for (int a = 4 * (req / 4); a < 4 * (req / 4) + 4; a++) v[a] = 1;
    end
    return v;
  endfunction

  // The agents a home INV goes to
  function automatic agent_vec_t inv_targets(int req);
    return COARSE ? some_groups(3, req) : some_agents(4);
  endfunction

  // Replies to a forward that wants them, and some of their WB_DATA beats
  // ahead of the reply. Now and then one agent breaks the rules with a
  // clean reply after one or both of its beats, and the other agents then
  // send no data. The forward of an I/O read brings data with every reply.
  function automatic void plan_replies(act_t a, longint sent);
    int k;
    int bad;
    bit recall;
    bit io_read;
    k = int'(a.trk);
    recall = a.recover || (a.fwd_op == FWD_RECALL);
    io_read = (a.op == OP_IO_READ);
    w_beats[k] = '0;
    bad = -1;
    if (a.fwd_op != FWD_INV && !io_read && $urandom_range(99) < 15) begin
      bad = $urandom_range(AGENTS - 1);
      while (!a.reply_from[bad]) bad = (bad + 1) % AGENTS;
    end
    for (int s = 0; s < AGENTS; s++) begin
      if (a.reply_from[s]) begin
        rsp_op_e op;
        longint  at;
        longint  first;
        longint  second;
        at = sent + longint'($urandom_range(25, 1));
        if (recall) begin
          op = (bad < 0 && $urandom_range(99) < 30) ? RSP_RECALL_DATA : RSP_RECALL_ACK;
        end else if (a.fwd_op == FWD_INV) begin
          op = RSP_INV_ACK;
        end else if (s == bad) begin
          op = ($urandom_range(1) == 0) ? RSP_ACCEPTS : RSP_EJECT;
        end else begin
          op = rsp_op_e'(4'(RSP_ACCEPTS) + 4'($urandom_range(3)));
        end
        if (s == bad) begin
          bit with_beat;
          with_beat = 0;
          at = sent + longint'($urandom_range(25, 8));
          if ($urandom_range(1) == 0) begin
            // Between the beats, or every other time in the cycle of the
            // first beat
            first  = at - longint'($urandom_range(4, 1));
            second = at + longint'($urandom_range(10, 1));
            n_bad_between++;
            if (n_bad_between % 2 == 0) begin
              with_beat = 1;
              first = at;
            end
          end else begin
            // After both beats, or with the second in the reply's cycle
            second = at - longint'($urandom_range(3));
            first  = second - longint'($urandom_range(3, 1));
          end
          sched_beats(first, second, s, k, with_beat);
          sched_rsp(at, op, s, k, with_beat);
          continue;
        end else if ((io_read || op inside {RSP_PUTS, RSP_PUTX, RSP_RECALL_DATA}) &&
                     $urandom_range(99) < 50) begin
          first  = sent + 1 + longint'($urandom_range(int'(at - sent - 1)));
          second = first + longint'($urandom_range(8, 1));
          sched_beats(first, second, s, k, 0, 1);
        end
        sched_rsp(at, op, s, k);
      end
    end
  endfunction

  // The target's answer to DATA_STASH: a reply, now and then one that comes
  // late enough for the tracker to time out, or a cancel from the data
  // buffer on a poisoned beat
  function automatic longint plan_stash(act_t a, longint t);
    int k;
    int r;
    longint at;
    k = int'(a.trk);
    r = $urandom_range(99);
    at = t + (($urandom_range(99) < 8) ? longint'($urandom_range(1500, 600)) :
              longint'($urandom_range(60, 1)));
    // A tracker that has not timed out yet gets a late reply more often,
    // timed past its own timeout, so that the record names the stash phase.
    // Most stashing writes wait in a chain long enough to time out before
    // their final pass, and a late reply alone seldom lands in that phase.
    // Writes to memory keep the usual timing, which lets the stash settle
    // before the hand-off.
    if (!m[k].counted && !a.need.mem_wr && cfg.timeout != 0 && $urandom_range(99) < 45) begin
      longint expiry;
      expiry = rst_cycle + (m[k].stamp + longint'(cfg.timeout)) * longint'(PRESCALE);
      if (expiry < t + 100) expiry = t + 100;
      at = expiry + longint'(TO_GROUPS) + longint'($urandom_range(200, 4));
    end
    if (r < 12) begin
      at = t + longint'($urandom_range(40, 1));
      sched(at, EV_CANCEL, k);
    end else begin
      sched_rsp(at, (r < 60) ? RSP_STASH_KEPT : RSP_STASH_DROPPED, int'(a.stash_target), k);
    end
    return at;
  endfunction

  // Now and then the target answers a stash twice, or answers one that the
  // data buffer cancelled. The tracker holds the answer it took for a cycle
  // or two at least, so the second reply is sent right behind it.
  function automatic void plan_second(int k, longint t);
    rsp_msg_t r;
    if ($urandom_range(99) >= 30) return;
    r = '0;
    r.op = ($urandom_range(1) == 0) ? RSP_STASH_KEPT : RSP_STASH_DROPPED;
    r.src = agent_t'(m[k].hint.target);
    r.trk = trk_t'(k);
    second_q.push_back('{at: t + longint'($urandom_range(2, 1)), msg: r, with_beat: 0});
  endfunction

  // The decision D3 takes for a pass, and what the other units then do
  function automatic act_t decide(pass_t p, longint t, output bit wake_now, output int wk,
                                  output int ws, output int ww);
    act_t a;
    int   k;
    int   r;
    bit   drop_pass;
    longint stash_at;
    k = int'(p.trk);
    stash_at = t;
    // The RESOLVE after a stash drop or cancel
    drop_pass = (p.kind == PASS_RESOLVE) && (p.reply == RSP_STASH_DROPPED);
    a = '0;
    a.valid = 1;
    a.trk = p.trk;
    a.src = p.src;
    a.txn = p.txn;
    a.addr = p.addr;
    a.op = p.op;
    wake_now = 0;
    wk = 0;
    ws = 0;
    ww = 0;
    r = $urandom_range(99);
    if (p.kind == PASS_LOOKUP && p.op == OP_RECOVER && !w_recovered[k]) begin
      r = 100;
    end
    if ((p.kind == PASS_LOOKUP || drop_pass) && r < 12) begin
      // Park, woken now, later, or by a stray wake-up of the same kind
      a.park = 1;
      a.park_on = park_e'($urandom_range(2));
      a.park_set = set_t'($urandom_range(SETS - 1));
      a.park_way = way_t'($urandom_range(7));
      // A read parked on a fill reads its line ahead into an empty slot,
      // and the line comes before or after the wake-up
      if (p.kind == PASS_LOOKUP && a.park_on == PARK_FILL && !p.ahead && !w_full[k] &&
          p.op inside {OP_GETS, OP_GET_INSTR, OP_GETX}) begin
        a.mem_rd = 1;
        w_full[k] = 1;
        sched(t + longint'($urandom_range(60, 1)), EV_FULL, k);
      end
      begin
        longint when;
        when = ($urandom_range(99) < 25) ? t : t + longint'($urandom_range(40, 1));
        if (when == t) begin
          wake_now = 1;
          wk = int'(a.park_on);
          ws = int'(a.park_set);
          ww = int'(a.park_way);
        end else begin
          sched(when,
                (a.park_on == PARK_FILL) ? EV_INSTALL :
                (a.park_on == PARK_WAY) ? EV_WAYFREE : EV_VCRD,
                k, int'(a.park_set), int'(a.park_way));
        end
      end
      return a;
    end
    if (r < 20 && r >= 12) begin
      a.replay = 1;
      return a;
    end
    // It writes I and asks for nothing
    if (drop_pass) return a;
    // At 64 agents a recovery brings 64 replies, so fewer of them leave RSP
    // in room for the other replies
    if (p.kind == PASS_LOOKUP && !w_recovered[k] &&
        (r == 100 || (r >= 20 && r < (COARSE ? 21 : 24)))) begin
      // Broadcast recovery: RECALL to every agent. Recalled dirty data
      // fills the slot before the RECOVER pass.
      w_recovered[k] = 1;
      if (!w_full[k] && $urandom_range(1) == 0) begin
        w_full[k] = 1;
        sched(t + longint'($urandom_range(4, 1)), EV_FULL, k);
      end
      a.recover = 1;
      a.need.replies = 1;
      a.reply_from = ALL_AGENTS;
      a.fwd_valid = 1;
      a.fwd_op = FWD_RECALL;
      a.fwd_to_home = 1;
    end else if (p.kind == PASS_RESOLVE || p.kind == PASS_RECOVER) begin
      a.need.mem_wr = p.reply_data && ($urandom_range(99) < 80);
      a.rsp_valid = ($urandom_range(99) < 15);
      a.error = ($urandom_range(99) < 5);
    end else begin
      case (p.op)
        OP_GETS, OP_GET_INSTR, OP_GETX, OP_UPGRADE: begin
          a.error = ($urandom_range(99) < 5);
          a.need.comp_ack = !a.error;
          a.rsp_valid = a.error || ($urandom_range(99) < 10);
          r = $urandom_range(99);
          if (!a.error && r < 35) begin
            a.fwd_valid = 1;
            a.fwd_op = (p.op == OP_GET_INSTR) ? FWD_GET_INSTR : FWD_GETS;
            a.need.replies = 1;
            a.reply_from = '0;
            a.reply_from[$urandom_range(AGENTS-1)] = 1;
          end else if (!a.error && r < 55) begin
            a.fwd_valid = 1;
            a.fwd_op = ($urandom_range(1) == 0) ? FWD_INV : FWD_GETX;
            a.fwd_targets = some_agents(3);
            // A GETX's INV goes to whole groups but the requester
            if (COARSE && a.fwd_op == FWD_INV) begin
              a.fwd_targets = some_groups(3, -1) & ~(agent_vec_t'(1) << p.src);
            end
          end
        end
        OP_PUTX: begin
          a.rsp_valid   = 1;
          a.need.mem_wr = ($urandom_range(99) < 60);
        end
        OP_EJECT: begin
          a.rsp_valid = 1;
        end
        OP_ATOMIC: begin
          a.rsp_valid = 1;
          a.need.operand = 1;
          a.need.data = 1;
          a.need.alu = 1;
          a.need.mem_wr = 1;
          a.need.comp_ack = 1;
          if ($urandom_range(99) < 40) begin
            a.fwd_valid = 1;
            a.need.replies = 1;
            if ($urandom_range(1) == 0) begin
              a.fwd_op = FWD_INV;
              a.reply_from = inv_targets(int'(p.src));
            end else begin
              a.fwd_op = FWD_RECALL;
              a.reply_from = '0;
              a.reply_from[$urandom_range(AGENTS-1)] = 1;
            end
          end
        end
        OP_IO_READ: begin
          a.need.data = 1;
          a.need.io = ($urandom_range(1) == 0);
          a.error = ($urandom_range(99) < 5);
          if ($urandom_range(99) < 30) begin
            a.fwd_valid = 1;
            a.fwd_op = FWD_GETS;
            a.fwd_to_home = 1;
            a.need.replies = 1;
            a.reply_from = '0;
            a.reply_from[$urandom_range(AGENTS-1)] = 1;
          end
        end
        default: begin
          // I/O writes, flush, invalidate
          a.need.mem_wr = ($urandom_range(99) < 60);
          a.need.io = ($urandom_range(1) == 0);
          a.error = ($urandom_range(99) < 5);
          if ($urandom_range(99) < 50) begin
            a.fwd_valid = 1;
            a.fwd_to_home = 1;
            a.need.replies = 1;
            if ($urandom_range(1) == 0) begin
              a.fwd_op = FWD_INV;
              a.reply_from = inv_targets(-1);
            end else begin
              a.fwd_op = FWD_RECALL;
              a.reply_from = '0;
              a.reply_from[$urandom_range(AGENTS-1)] = 1;
            end
          end
        end
      endcase
    end

    // A line read ahead is used by a decision that reads memory, here one
    // without a forward to an owner, and dropped by any other
    if (p.ahead) begin
      a.ahead_drop = a.error || a.recover || (a.fwd_valid && a.fwd_op != FWD_INV);
      a.mem_rd = 0;
      if (a.ahead_drop) begin
        a.send_valid = 0;
        w_full[k] = 0;
        n_ahead_drop++;
      end else begin
        n_ahead_used++;
      end
    end

    // The final pass of a stashing I/O write, after which no reply or
    // recovery follows. A refused hint changes nothing in the tracker, and
    // an accepted one makes it wait for the target's answer.
    if (p.op inside {OP_IO_WR_FULL, OP_IO_WR_PART} && p.hint.stash && p.kind != PASS_RECOVER &&
        !a.need.replies && !a.recover && !a.error) begin
      if (int'(p.hint.target) >= AGENTS || $urandom_range(99) < 15) begin
        a.stash_refused = 1;
      end else begin
        a.need.stash = 1;
        a.stash_target = agent_t'(p.hint.target);
        a.send_valid = 1;
        a.send_op = DAT_DATA_STASH;
        n_stash_final++;
        stash_at = plan_stash(a, t);
      end
    end

    // What the other units do about it
    if (a.fwd_valid) begin
      longint sent;
      sent = t + longint'($urandom_range(12));
      sched(sent, EV_FWD, k);
      if (a.need.replies) plan_replies(a, sent);
    end
    if (a.rsp_valid) sched(t + longint'($urandom_range(10)), EV_RSP, k);
    if (a.need.comp_ack && !w_cack[k]) begin
      w_cack[k] = 1;
      // A few requesters take long enough for the tracker to time out
      begin
        int unsigned delay;
        delay = ($urandom_range(99) == 0) ? $urandom_range(1500, 600) : $urandom_range(40, 2);
        sched_rsp(t + longint'(delay), RSP_COMP_ACK, int'(p.src), k);
      end
    end
    if ((a.need.data || a.need.alu) && !w_full[k]) begin
      w_full[k] = 1;
      sched(t + longint'($urandom_range(40, 1)), EV_FULL, k);
    end
    if ((a.need.operand || a.need.alu) && !w_opnd[k]) begin
      w_opnd[k] = 1;
      sched(t + longint'($urandom_range(30)), EV_OPND, k);
    end
    // The memory write of a stashing write is handed over at any time, just
    // after the target's answer, or well after it. Just after a drop the
    // I/O port gets its result while the drop's RESOLVE is still owed, and
    // well after an answer the stash has settled before the hand-off.
    if (a.need.mem_wr) begin
      longint write_at;
      write_at = t + longint'($urandom_range(30, 1));
      if (a.need.stash) begin
        case ($urandom_range(2))
          0: write_at = t + longint'($urandom_range(80, 1));
          1: write_at = stash_at + longint'($urandom_range(3, 1));
          default: write_at = stash_at + longint'($urandom_range(40, 8));
        endcase
      end
      sched(write_at, EV_WR, k);
    end
    return a;
  endfunction

  // -----------------------------------------------------------------------
  // Drive one cycle
  // -----------------------------------------------------------------------
  bit drv_take_kill;

  task automatic drive();
    bit wake_now;
    bit second_rsp;
    int with_beat_rsp;
    int wk;
    int ws;
    int ww;
    // Allocation register of the pick a cycle ago
    alloc_valid = rst_n && pick_held;
    alloc = pick_req_held;
    alloc_tracker = pick_trk_held;
    pick = 0;
    pick_req = '0;
    pass_ready = ($urandom_range(99) < ready_pct);
    act = '0;
    install_valid = 0;
    install_set = '0;
    install_way = '0;
    way_free_valid = 0;
    way_free_set = '0;
    vcrd_free = 0;
    rsp_in_valid = 0;
    rsp_in = '0;
    evt_full = '0;
    evt_wr = '0;
    evt_fwd = '0;
    evt_rsp = '0;
    evt_operand = '0;
    evt_alu = '0;
    evt_io = '0;
    evt_dat_in = '0;
    evt_dat_beat = '0;
    dat_beat_src = '0;
    evt_stash_cancel = '0;
    if (!rst_n) return;

    // D3 decision of the pass taken three cycles ago
    wake_now = 0;
    if (pipe_q.size() > 0 && pipe_q[0].at == cycle) begin
      pipe_t pe;
      pe  = pipe_q.pop_front();
      act = decide(pe.p, cycle, wake_now, wk, ws, ww);
      if (wake_now) begin
        n_park_same++;
        if (wk == int'(PARK_FILL)) begin
          install_valid = 1;
          install_set   = set_t'(ws);
          install_way   = way_t'(ww);
        end else if (wk == int'(PARK_WAY)) begin
          way_free_valid = 1;
          way_free_set   = set_t'(ws);
        end else begin
          vcrd_free = 1;
        end
      end
    end

    // Events and wake-ups that are due
    for (int i = 0; i < ev_q.size(); i++) begin
      if (ev_q[i].at <= cycle) begin
        int k;
        bit used;
        k = ev_q[i].trk;
        used = 1;
        // A second event of one kind for one tracker waits a cycle
        case (ev_q[i].kind)
          EV_FULL:
          if (evt_full[k]) used = 0;
          else evt_full[k] = 1;
          EV_WR:
          if (evt_wr[k]) used = 0;
          else evt_wr[k] = 1;
          EV_FWD:
          if (evt_fwd[k]) used = 0;
          else evt_fwd[k] = 1;
          EV_RSP:
          if (evt_rsp[k]) used = 0;
          else evt_rsp[k] = 1;
          EV_OPND:
          if (evt_operand[k]) used = 0;
          else evt_operand[k] = 1;
          EV_ALU:
          if (evt_alu[k]) used = 0;
          else evt_alu[k] = 1;
          EV_IO:
          if (evt_io[k]) used = 0;
          else evt_io[k] = 1;
          EV_INSTALL: begin
            if (install_valid) used = 0;
            else begin
              install_valid = 1;
              install_set   = set_t'(ev_q[i].a);
              install_way   = way_t'(ev_q[i].b);
            end
          end
          EV_WAYFREE: begin
            if (way_free_valid) used = 0;
            else begin
              way_free_valid = 1;
              way_free_set   = set_t'(ev_q[i].a);
            end
          end
          EV_VCRD: vcrd_free = 1;
          EV_CANCEL:
          if (evt_stash_cancel[k]) used = 0;
          else evt_stash_cancel[k] = 1;
          default: ;
        endcase
        if (used) begin
          ev_q.delete(i);
          i--;
        end
      end
    end

    // A clean reply due with its agent's first beat goes out now, the oldest
    // first, and keeps DATA in free for that beat. Waiting behind other
    // replies and beats would let the agent's second beat overtake the held
    // first one, and the reply would no longer come with a beat.
    with_beat_rsp = -1;
    for (int i = 0; i < rsp_q.size(); i++) begin
      if (rsp_q[i].with_beat && rsp_q[i].at <= cycle &&
          (with_beat_rsp < 0 || rsp_q[i].at < rsp_q[with_beat_rsp].at))
        with_beat_rsp = i;
    end

    // One WB_DATA beat, the oldest due. The top raises the tracker's events
    // only for a beat that the tracker takes from its agent.
    beat_on = 0;
    if (with_beat_rsp < 0) begin
      int oldest;
      oldest = -1;
      for (int i = 0; i < beat_q.size(); i++) begin
        // An agent sends beat 1 after its beat 0, even when beat 0 is held
        // for a clean reply
        if (beat_q[i].at <= cycle && !beat_q[i].with_rsp &&
            (oldest < 0 || beat_q[i].at < beat_q[oldest].at) &&
            !(beat_q[i].last && !beat_q[i].overtake && low_queued(i)))
          oldest = i;
      end
      if (oldest >= 0) begin
        drive_beat(oldest);
        beat_q.delete(oldest);
      end
    end

    // Stray wake-ups
    if (!install_valid && $urandom_range(99) < 3) begin
      install_valid = 1;
      install_set   = set_t'($urandom_range(SETS - 1));
      install_way   = way_t'($urandom_range(7));
    end
    if (!way_free_valid && $urandom_range(99) < 3) begin
      way_free_valid = 1;
      way_free_set   = set_t'($urandom_range(SETS - 1));
    end
    if ($urandom_range(99) < 2) vcrd_free = 1;

    // A second stash reply from the target, while its tracker still holds the
    // first. It goes ahead of the ordinary replies, because the tracker may
    // complete a cycle or two after the first.
    second_rsp = 0;
    for (int i = 0; i < second_q.size() && with_beat_rsp < 0; i++) begin
      if (second_q[i].at <= cycle) begin
        int k;
        k = int'(second_q[i].msg.trk);
        if (!second_rsp && bad_rsp_pct > 0 && m[k].live && m[k].need.stash &&
            m[k].stash_reply) begin
          second_rsp = 1;
          rsp_in_valid = 1;
          rsp_in = second_q[i].msg;
        end
        second_q.delete(i);
        i--;
      end
    end

    // One RSP in: the reply with a beat, the oldest due reply, or a stray one
    if (!second_rsp) begin
      int chosen;
      chosen = with_beat_rsp;
      for (int i = 0; i < rsp_q.size() && with_beat_rsp < 0; i++) begin
        // A clean reply meant to follow its agent's first beat waits for it
        if (!rsp_q[i].with_beat &&
            rsp_q[i].msg.op inside {RSP_ACCEPTS, RSP_EJECT, RSP_RECALL_ACK} &&
            first_beat_pending(int'(rsp_q[i].msg.trk), int'(rsp_q[i].msg.src))) begin
          continue;
        end
        if (rsp_q[i].at <= cycle && (chosen < 0 || rsp_q[i].at < rsp_q[chosen].at)) chosen = i;
      end
      if (chosen >= 0) begin
        rsp_in_valid = 1;
        rsp_in = rsp_q[chosen].msg;
        if (rsp_q[chosen].with_beat) begin
          int h;
          h = held_beat(int'(rsp_in.trk), int'(rsp_in.src));
          if (h >= 0) begin
            drive_beat(h);
            beat_q.delete(h);
          end
        end
        rsp_q.delete(chosen);
      end else if ($urandom_range(99) < bad_rsp_pct) begin
        int k;
        rsp_in_valid = 1;
        rsp_in = '0;
        rsp_in.op = rsp_op_e'($urandom_range(15));
        rsp_in.src = agent_t'($urandom_range(AGENTS - 1));
        rsp_in.trk = trk_t'($urandom_range((TRACKERS < TRK_MAX) ? TRACKERS : TRACKERS - 1));
        // Half of them nearly fit: a reply of the wrong kind from an agent
        // the tracker waits for, or a COMP_ACK from the wrong agent
        k = $urandom_range(TRACKERS - 1);
        if ($urandom_range(1) == 0 && m[k].live && m[k].rphase && m[k].pending != '0) begin
          int s;
          s = $urandom_range(AGENTS - 1);
          while (!m[k].pending[s]) s = (s + 1) % AGENTS;
          rsp_in.trk = trk_t'(k);
          rsp_in.src = agent_t'(s);
          case (m[k].rkind)
            RK_OWNER: rsp_in.op = ($urandom_range(1) == 0) ? RSP_INV_ACK : RSP_RECALL_DATA;
            RK_INV:   rsp_in.op = ($urandom_range(1) == 0) ? RSP_ACCEPTS : RSP_RECALL_ACK;
            default:  rsp_in.op = ($urandom_range(1) == 0) ? RSP_INV_ACK : RSP_PUTX;
          endcase
        end else if (m[k].live && m[k].need.comp_ack && !m[k].cack) begin
          rsp_in.trk = trk_t'(k);
          rsp_in.src = agent_t'((int'(m[k].src) + 1) % AGENTS);
          rsp_in.op  = RSP_COMP_ACK;
        end else if (m[k].live && m[k].need.stash) begin
          // A stash reply from another agent while the target's is awaited,
          // or a second one from the target
          rsp_in.trk = trk_t'(k);
          rsp_in.op  = ($urandom_range(1) == 0) ? RSP_STASH_KEPT : RSP_STASH_DROPPED;
          rsp_in.src = agent_t'(m[k].hint.target);
          if (!m[k].stash_reply) begin
            rsp_in.src =
                agent_t'((int'(m[k].hint.target) + $urandom_range(AGENTS - 1, 1)) % AGENTS);
          end
        end
        // Now and then a stash reply from an agent that is not the target,
        // from the target for another tracker, a second one from the
        // target, or one for a free tracker
        if ($urandom_range(99) < 25) begin
          int waiting[$];
          int answered[$];
          int idle[$];
          int w;
          for (int j = 0; j < TRACKERS; j++) begin
            if (stash_waits(j)) waiting.push_back(j);
            if (m[j].live && m[j].need.stash && m[j].stash_reply) answered.push_back(j);
            if (!m[j].live) idle.push_back(j);
          end
          w = (waiting.size() > 0) ? waiting[$urandom_range(waiting.size()-1)] : -1;
          rsp_in.op = ($urandom_range(1) == 0) ? RSP_STASH_KEPT : RSP_STASH_DROPPED;
          case ($urandom_range(
              3
          ))
            0: begin
              if (w >= 0) begin
                rsp_in.trk = trk_t'(w);
                rsp_in.src =
                    agent_t'((int'(m[w].hint.target) + $urandom_range(AGENTS - 1, 1)) % AGENTS);
              end
            end
            1: begin
              if (w >= 0) begin
                rsp_in.src = agent_t'(m[w].hint.target);
                rsp_in.trk = trk_t'((w + $urandom_range(TRACKERS - 1, 1)) % TRACKERS);
              end
            end
            2: begin
              if (answered.size() > 0) begin
                int a;
                a = answered[$urandom_range(answered.size() - 1)];
                rsp_in.trk = trk_t'(a);
                rsp_in.src = agent_t'(m[a].hint.target);
              end
            end
            default: begin
              if (idle.size() > 0) rsp_in.trk = trk_t'(idle[$urandom_range(idle.size()-1)]);
            end
          endcase
        end
        // A stray stash reply is never the one awaited, which the data
        // buffer's cancel may stand for
        if (rsp_in.op inside {RSP_STASH_KEPT, RSP_STASH_DROPPED} && rsp_expected(rsp_in)) begin
          rsp_in.src = agent_t'((int'(rsp_in.src) + 1) % AGENTS);
        end
        // The rule on a clean reply after data covers one agent's data in a
        // reply phase, so no stray clean reply goes where several sent beats
        begin
          int j;
          agent_vec_t from;
          j = int'(rsp_in.trk);
          if (j < TRACKERS) begin
            from = m[j].beat_from;
            if (evt_dat_beat[j]) from[dat_beat_src] = 1;
            if ($countones(from) > 1 && rsp_in.op inside {RSP_ACCEPTS, RSP_EJECT, RSP_RECALL_ACK})
              rsp_in.op = RSP_RETRY;
          end
        end
      end
    end

    // A stray WB_DATA beat from any agent, which raises no tracker event
    stray_on = 0;
    if (!beat_on && $urandom_range(99) < 20) begin
      stray_on = 1;
      dat_beat_src = agent_t'($urandom_range(AGENTS - 1));
    end

    // New operation on a line of the small set, now and then on the line
    // of the pick before
    if (gen_on && alloc_avail && out_of_reset >= 3 && $urandom_range(99) < alloc_pct) begin
      int r;
      pick = 1;
      r = $urandom_range(99);
      pick_req.op = (r < 50) ? trk_op_e'($urandom_range(3)) : (r < 60) ? OP_PUTX : (r < 65) ?
          OP_EJECT : (r < 75) ? OP_ATOMIC : trk_op_e'(4'(OP_IO_READ) + 4'($urandom_range(5)));
      pick_req.src = agent_t'($urandom_range(AGENTS - 1));
      pick_req.txn = txn_t'($urandom_range(255));
      pick_req.addr =
          lines[($urandom_range(99)<90)?$urandom_range(N_GOOD-1) : $urandom_range(N_LINES-1)];
      if ($urandom_range(99) < same_pct) pick_req.addr = last_addr;
      pick_req.qos = qos_t'($urandom_range(2));
      pick_req.amo = amo_op_e'($urandom_range(6));
      pick_req.dword = dword_idx_t'($urandom_range(7));
      // Stash hints on I/O writes, a few naming an agent outside the build
      pick_req.hint  = '0;
      if (pick_req.op inside {OP_IO_WR_FULL, OP_IO_WR_PART}) begin
        pick_req.hint.stash = ($urandom_range(99) < 70);
        pick_req.hint.target = ($urandom_range(99) < 85) ? 6'($urandom_range(AGENTS - 1)) :
            6'($urandom_range(63));
      end
      case (pick_req.op)
        OP_PUTX, OP_EJECT: pick_req.pool = POOL_WB;
        OP_IO_READ, OP_IO_WR_FULL, OP_IO_WR_PART: pick_req.pool = POOL_IO;
        OP_FLUSH, OP_INVAL, OP_RECOVER: pick_req.pool = POOL_RAS;
        default: pick_req.pool = pool_e'(pick_req.qos);
      endcase
    end
  endtask

  // -----------------------------------------------------------------------
  // Model step, after the outputs of the cycle have settled
  // -----------------------------------------------------------------------
  task automatic model_step();
    longint t;
    bit relooked;
    bit exp_kept;
    bit exp_dropped;
    t = cycle;
    exp_kept = 0;
    exp_dropped = 0;
    if (!rst_n) begin
      model_reset();
      env_reset();
      rst_cycle  = t + 1;
      first_take = -1;
      return;
    end
    for (int k = 0; k < TRACKERS; k++) stash_drop_before[k] = m[k].stash_drop;

    // A beat taken beside a clean reply from its agent counts as one after
    // the reply, so it is dropped when the tracker takes no data from that
    // agent now, even while other agents still owe it theirs
    begin
      bit want;
      want = (beat_with_reply >= 0) && beat_with_same &&
          !takes_data(beat_with_reply, beat_with_src);
      if (beat_drop != want) begin
        fail($sformatf("beat drop %0d, expected %0d (tracker %0d, agent %0d)", beat_drop, want,
                       beat_with_reply, beat_with_src));
      end
      if (beat_with_reply >= 0) begin
        if (!want) n_beat_with_kept++;
        else if (takes_any_data(beat_with_reply)) n_beat_drop_owed++;
        else if (beat_with_kind == RK_RECALL) n_beat_drop_recall++;
        else n_beat_drop_owner++;
      end
      beat_with_reply = -1;
    end

    // A. Registered reports of decisions taken last cycle
    if (err.valid) begin
      if (err.kind == ERR_PROTOCOL) begin
        if (!exp_rsp_rec) fail("protocol error not expected");
        else if (err.addr != exp_rsp_rec_addr) fail("protocol error address");
      end else if (err.kind == ERR_TIMEOUT) begin
        int k;
        k = int'(err.info[5:0]);
        n_timeout++;
        if (k != exp_to_rec) fail($sformatf("timeout record of tracker %0d, expected %0d", k,
                                            exp_to_rec));
        else if (err.addr != m[k].addr || err.info[15:12] != 4'(m[k].op)) fail("timeout fields");
        else if ((err.info[11:8] == 4'd14) != exp_to_stash) begin
          fail($sformatf(
               "timeout phase %0d of tracker %0d, stash phase expected %0d",
               err.info[11:8],
               k,
               exp_to_stash
               ));
        end
        if (err.info[11:8] == 4'd14) n_phase14++;
      end else begin
        fail("unexpected error kind");
      end
    end
    if (exp_rsp_rec && !(err.valid && err.kind == ERR_PROTOCOL)) fail("protocol error missing");
    if (exp_to_rec >= 0 && !(err.valid && err.kind == ERR_TIMEOUT)) begin
      fail($sformatf("timeout record of tracker %0d missing", exp_to_rec));
    end
    exp_to_rec = -1;

    // Every event is counted in the cycle after it is detected, whether or
    // not it gets the record
    for (int e = 0; e < ERR_TYPES; e++) begin
      int want;
      want = (e == int'(ERR_PROTOCOL)) ? int'(exp_rsp_err) :
          (e == int'(ERR_TIMEOUT)) ? exp_to_count : 0;
      if (int'(err_cnt[e]) != want) begin
        fail($sformatf("error count of type %0d is %0d, expected %0d", e, err_cnt[e], want));
      end
    end
    n_timeout_count += exp_to_count;
    if (exp_to_count > 1) n_timeout_multi++;
    exp_to_count = 0;
    exp_rsp_rec = exp_rsp_err;
    exp_rsp_rec_addr = exp_rsp_addr;
    exp_rsp_err = 0;

    if (amo_go_valid) begin
      int k;
      k = int'(amo_go.trk);
      n_amo++;
      if (k >= TRACKERS || !p_amo[k]) fail($sformatf("atomic start of tracker %0d too early", k));
      else if (amo_go.amo != m[k].amo || amo_go.dword != m[k].dword || amo_go.src != m[k].src ||
               amo_go.txn != m[k].txn)
        fail("atomic start fields");
      if (k < TRACKERS) begin
        m[k].amo_sent = 1;
        sched(t + longint'($urandom_range(10, 1)), EV_ALU, k);
      end
    end
    if (io_done_valid) begin
      int k;
      k = int'(io_done_trk);
      n_io++;
      if (k >= TRACKERS || !p_io[k]) fail($sformatf("I/O done of tracker %0d too early", k));
      else if (io_done_err != m[k].error) fail("I/O done error flag");
      if (k < TRACKERS) begin
        if (stash_waits(k)) n_io_before_stash++;
        if (m[k].stash_drop) n_io_during_drop++;
        m[k].io_sent = 1;
        sched(t + longint'($urandom_range(10, 1)), EV_IO, k);
      end
    end
    if (free_seen) begin
      int k;
      k = int'(free_seen_trk);
      n_free++;
      if (k >= TRACKERS || !p_comp[k]) begin
        fail($sformatf("tracker %0d completed too early", k));
      end
      // The trackers keep one flag for each beat and not one for each
      // agent, so with beats from several agents in the phase a beat 0 of
      // another agent's can stand in for the data reply's own
      if (k < TRACKERS && m[k].live && m[k].rdata && m[k].low_owed[m[k].owner]) begin
        if (m[k].beat_from == (agent_vec_t'(1) << m[k].owner)) begin
          fail($sformatf("tracker %0d completed before beat 0 of agent %0d's data reply", k,
                         m[k].owner));
        end else begin
          n_low_other++;
        end
      end
      if (k < TRACKERS && m[k].live) begin
        if (free_seen_pool != m[k].pool || free_seen_amo != (m[k].op == OP_ATOMIC)) begin
          fail("free fields");
        end
        m[k].live = 0;
        if (m[k].need.stash) begin
          if (!m[k].stash_wr_late) n_stash_reply_last++;
          else if (m[k].reply == RSP_STASH_DROPPED) n_stash_wr_late_dropped++;
          else n_stash_wr_late_kept++;
        end
        // Its successor on the line asks for a lookup
        begin
          int h;
          h = line_head(m[k].addr);
          if (h >= 0 && m[h].wait_pred) begin
            m[h].wait_pred = 0;
            set_due(h, PASS_LOOKUP, t);
            if (m[k].need.stash) n_stash_chain++;
          end
        end
        for (int i = 0; i < ev_q.size(); i++) begin
          if (ev_q[i].trk == k && (ev_q[i].kind < EV_INSTALL || ev_q[i].kind == EV_CANCEL)) begin
            ev_q.delete(i);
            i--;
          end
        end
        drop_beats(k);
      end
    end

    // Remember whether a first lookup sat in the candidate right after
    // its allocation
    for (int k = 0; k < TRACKERS; k++) begin
      if (m[k].live && m[k].alloc_cycle == t - 1 && m[k].first_open) begin
        first_presented[k] = (pass_valid && int'(pass.trk) == k) ? 1 : 2;
      end
    end

    // B. Chain decision of the tracker written last cycle, whose compare
    // ran in its allocation cycle. Trackers with a bad address are never
    // tails, so a second request for such a line is checked on its own.
    for (int k = 0; k < TRACKERS; k++) begin
      if (m[k].live && !m[k].determined && m[k].alloc_cycle == t - 1) begin
        bit older;
        bit just_freed;
        older = 0;
        for (int j = 0; j < TRACKERS; j++) begin
          if (j != k && m[j].live && m[j].addr == m[k].addr &&
              m[j].alloc_cycle < m[k].alloc_cycle) begin
            if (m[j].alloc_cycle == m[k].alloc_cycle - 1) n_back_to_back++;
            if (m[j].bad) n_bad_alone++;
            else older = 1;
          end
        end
        just_freed = free_seen && int'(free_seen_trk) != k &&
            m[k].addr == m[int'(free_seen_trk)].addr;
        if (!older && just_freed) n_same_cycle++;
        m[k].determined = 1;
        if (older) begin
          n_chain++;
          m[k].wait_pred = 1;
          if (m[k].due) begin
            m[k].due = 0;
            if (first_presented[k] == 1) begin
              m[k].doomed = 1;
              n_doomed++;
            end
          end
        end
      end
    end

    // Kill of the pass taken last cycle: a doomed lookup, or a first lookup
    // whose compare found its line busy. A first lookup from the allocation
    // register gets its bad address flag here too.
    if (first_take >= 0 && m[first_take].wait_pred) exp_kill = 1;
    first_take = -1;
    if (pass_kill != exp_kill) fail($sformatf("kill %0d, expected %0d", pass_kill, exp_kill));
    if (pass_kill) took_v[0] = 0;
    if (pass_bad != exp_pass_bad) begin
      fail($sformatf("bad address flag %0d, expected %0d", pass_bad, exp_pass_bad));
    end
    exp_pass_bad = 0;
    if (pass_kill) begin
      n_kill++;
      // The pass never reaches D3
      if (pipe_q.size() > 0 && pipe_q[pipe_q.size()-1].taken == t - 1) begin
        int k;
        k = int'(pipe_q[pipe_q.size()-1].p.trk);
        void'(pipe_q.pop_back());
        if (k < TRACKERS) m[k].flight = 0;
      end else begin
        fail("kill with no pass taken");
      end
    end
    exp_kill = 0;

    // C. Readiness at the start of this cycle
    for (int k = 0; k < TRACKERS; k++) begin
      bit q;
      q = quiet(k);
      s_met[k] = met_of(k);
      s_comp[k] = q && s_met[k] && (!m[k].need.io || m[k].io) && stash_met(k);
      s_io[k] = quiet_io(k) && s_met[k] && m[k].need.io && !m[k].io_sent;
      s_amo[k] = m[k].live && m[k].need.alu && !m[k].amo_sent && m[k].full && m[k].opnd &&
          !m[k].wait_pred && !m[k].due && !m[k].flight && !m[k].parked && !m[k].rphase &&
          !m[k].relook;
      // Liveness
      m[k].ready_for = s_comp[k] ? m[k].ready_for + 1 : 0;
      m[k].amo_for = s_amo[k] ? m[k].amo_for + 1 : 0;
      m[k].io_for = s_io[k] ? m[k].io_for + 1 : 0;
      if (m[k].ready_for > 3 * TRACKERS) begin
        fail($sformatf("tracker %0d can complete but does not", k));
        m[k].ready_for = 0;
      end
      // The I/O port gets its result without waiting for the stash
      if (m[k].io_for > 3 * TRACKERS) begin
        fail($sformatf("tracker %0d can release its I/O operation but does not", k));
        m[k].io_for = 0;
      end
      if (m[k].amo_for > 3 * TRACKERS) begin
        fail($sformatf("tracker %0d can start its atomic but does not", k));
        m[k].amo_for = 0;
      end
      // Data accepted exactly from the agents that can send it
      if (dat_expect[k] != takes_data(k, int'(dat_beat_src))) begin
        fail($sformatf("DATA in expectation of tracker %0d from agent %0d: %0d", k,
                       dat_beat_src, dat_expect[k]));
      end
      // An atomic takes its operand from its requester until the operand event
      if (opnd_expect[k] != (m[k].live && m[k].need.operand && !m[k].opnd &&
                             dat_beat_src == agent_t'(m[k].src))) begin
        fail($sformatf("OPERAND expectation of tracker %0d from agent %0d", k, dat_beat_src));
      end
      if (stray_on && m[k].live) begin
        if (m[k].rphase && m[k].rkind != RK_INV && !m[k].pending[dat_beat_src]) n_stray_not_owed++;
        if (m[k].rdata && m[k].owner != dat_beat_src) n_stray_not_owner++;
      end
    end

    // Timeouts of the group read last cycle, with its ages of that cycle.
    // The lowest one is recorded unless its tracker completes first or a
    // reply error takes the record.
    begin
      int group;
      int lowest;
      group  = int'((t - 1 - rst_cycle) % longint'(TO_GROUPS));
      lowest = -1;
      for (int j = 0; j < int'(TO_GROUP) && t > rst_cycle; j++) begin
        int k;
        k = group * int'(TO_GROUP) + j;
        if (m[k].live && !m[k].counted && cfg.timeout != 0 &&
            tick_at(t - 1) - m[k].stamp >= longint'(cfg.timeout)) begin
          m[k].counted = 1;
          exp_to_count++;
          if (lowest < 0) lowest = k;
        end
      end
      if (to_pend >= 0 && m[to_pend].live) begin
        exp_to_rec   = to_pend;
        exp_to_stash = phase14(to_pend);
      end
      to_pend = lowest;
    end

    // D. The new tracker's lookup went straight to the candidate, or its set
    // was busy and it did not
    if (exp_bypass) begin
      if (!pass_valid || int'(pass.trk) != exp_bypass_trk || pass.kind != PASS_LOOKUP) begin
        fail($sformatf("lookup of new tracker %0d not offered the next cycle", exp_bypass_trk));
      end else n_bypass++;
    end
    if (exp_no_bypass) begin
      if (pass_valid && int'(pass.trk) == exp_bypass_trk) begin
        fail($sformatf("lookup of new tracker %0d offered the next cycle while its set was busy",
                       exp_bypass_trk));
      end else n_new_busy++;
    end

    // E. Inputs of this cycle, in the order the rules apply them. The new
    // lookup is offered straight from the allocation register when the
    // candidate is empty, and goes into the candidate when it frees unless
    // its set will still be busy in the next cycle: taken in one of the last
    // two cycles, or the candidate's own set.
    begin
      bit cand_valid;
      bit direct;
      bit competing;
      bit busy;
      bit to_cand;
      direct = alloc_valid && pass_valid && pass.trk == alloc_tracker;
      cand_valid = pass_valid && !direct;
      competing = 0;
      for (int k = 0; k < TRACKERS; k++) begin
        if (m[k].live && m[k].due && m[k].due_from <= t &&
            !(pass_valid && int'(pass.trk) == k && !m[k].doomed)) begin
          // A doomed first lookup in the candidate does not stand for the
          // lookup its tracker asks for after its wake-up. A tracker written
          // in the cycle before may already hold the pick.
          competing = 1;
        end
      end
      if (alloc_valid && !cand_valid && !competing && !direct) begin
        fail($sformatf("lookup of new tracker %0d not offered from the allocation register",
                       alloc_tracker));
      end
      if (direct) n_direct++;
      busy = (took_v[0] && took_set[0] == set_of(alloc.addr)) ||
          (took_v[1] && took_set[1] == set_of(alloc.addr)) ||
          (cand_valid && set_of(pass.addr) == set_of(alloc.addr));
      to_cand = alloc_valid && !competing &&
          ((direct && !pass_ready) || (!direct && cand_valid && pass_ready));
      exp_bypass = to_cand && !busy;
      exp_no_bypass = to_cand && busy;
      exp_bypass_trk = int'(alloc_tracker);
    end

    // Sticky events
    for (int k = 0; k < TRACKERS; k++) begin
      if (m[k].live) begin
        m[k].full |= evt_full[k];
        m[k].wr |= evt_wr[k];
        m[k].alu |= evt_alu[k];
        m[k].io |= evt_io[k];
        m[k].opnd |= evt_operand[k];
        m[k].datin |= evt_dat_in[k];
        m[k].low_any |= evt_dat_beat[k] && !evt_dat_in[k];
        beat_before[k] = m[k].beat_from;
        beat_last_before[k] = beat_last[k];
        if (evt_dat_beat[k]) begin
          m[k].beat_from[dat_beat_src] = 1;
          beat_last[k] = int'(dat_beat_src);
          if (!evt_dat_in[k]) begin
            m[k].beat_low[dat_beat_src] = 1;
            m[k].low_owed[dat_beat_src] = 0;
          end else if (!m[k].beat_low[dat_beat_src]) begin
            m[k].low_owed[dat_beat_src] = 1;
            n_beat_overtake++;
          end
        end
        m[k].fwd_done |= evt_fwd[k];
        m[k].rsp_done |= evt_rsp[k];
      end
    end

    // Replies
    if (rsp_in_valid) begin
      if (rsp_expected(rsp_in)) begin
        int k;
        int s;
        k = int'(rsp_in.trk);
        s = int'(rsp_in.src);
        if (rsp_in.op == RSP_COMP_ACK) m[k].cack = 1;
        else if (rsp_in.op == RSP_STASH_KEPT) begin
          m[k].stash_reply = 1;
          exp_kept = 1;
          n_stash_kept++;
          stash_settled(k);
          plan_second(k, t);
        end else if (rsp_in.op == RSP_STASH_DROPPED) begin
          stash_lost(k, t);
          exp_dropped = 1;
          n_stash_dropped++;
          plan_second(k, t);
        end else begin
          bit data;
          rsp_op_e op;
          op = rsp_in.op;
          data = op inside {RSP_PUTS, RSP_PUTX, RSP_RECALL_DATA};
          // A clean reply after its agent's data: one protocol error, and
          // the reply counts as the one that carries data. A beat of the
          // reply's own cycle does not count, and where several agents sent
          // beats only the agent of the latest one is caught.
          if (op inside {RSP_ACCEPTS, RSP_EJECT, RSP_RECALL_ACK} && beat_before[k][s] &&
              beat_last_before[k] == s) begin
            if (m[k].op == OP_IO_READ) begin
              n_io_data_clean++;
            end else begin
              exp_rsp_err = 1;
              exp_rsp_addr = m[k].addr;
              data = 1;
              op = (op == RSP_ACCEPTS) ? RSP_PUTS : (op == RSP_EJECT) ? RSP_PUTX : RSP_RECALL_DATA;
              if (m[k].rkind == RK_RECALL) begin
                if (m[k].datin) n_late_recall_both++;
                else n_late_recall_one++;
              end else begin
                if (m[k].datin) n_late_owner_both++;
                else n_late_owner_one++;
              end
            end
          end
          if (op inside {RSP_ACCEPTS, RSP_EJECT, RSP_RECALL_ACK} && evt_dat_beat[k]) begin
            beat_with_reply = k;
            beat_with_kind  = m[k].rkind;
            beat_with_src   = s;
            beat_with_same  = (int'(dat_beat_src) == s);
          end
          m[k].pending[s] = 0;
          if (op == RSP_INV_ACK && m[k].op == OP_ATOMIC && s == int'(m[k].src)) n_inv_requester++;
          if (op != RSP_INV_ACK && (data || !m[k].rdata)) begin
            m[k].owner = rsp_in.src;
            m[k].reply = op;
          end
          if (m[k].op == OP_IO_READ && m[k].rkind == RK_OWNER) begin
            m[k].io_answered = 1;
            m[k].io_from = rsp_in.src;
          end
          m[k].rdata |= data;
          // Beats of a data reply that were not sent ahead land soon after
          if (data && !w_beats[k][s]) begin
            longint first;
            first = cycle + longint'($urandom_range(30, 0));
            sched_beats(first, first + longint'($urandom_range(4, 1)), s, k, 0, 1);
          end
        end
      end else begin
        exp_rsp_err = 1;
        n_rsp_err++;
        if (rsp_in.op inside {RSP_STASH_KEPT, RSP_STASH_DROPPED}) begin
          int j;
          j = int'(rsp_in.trk);
          if (j >= TRACKERS || !m[j].live) n_stash_wrong_trk++;
          else if (stash_waits(j)) n_stash_wrong_agent++;
          else n_stash_not_waiting++;
          if (j < TRACKERS && m[j].live && m[j].need.stash && m[j].stash_reply &&
              int'(rsp_in.src) == int'(m[j].hint.target))
            n_stash_second++;
        end
        // The log names the line of the tracker the reply addressed, or
        // none when that tracker is free or out of range
        exp_rsp_addr = '0;
        if (int'(rsp_in.trk) < TRACKERS && m[int'(rsp_in.trk)].live) begin
          exp_rsp_addr = m[int'(rsp_in.trk)].addr;
        end
      end
    end

    // DATA_STASH cancelled by the data buffer, which does so only while
    // the reply is awaited
    for (int k = 0; k < TRACKERS; k++) begin
      if (evt_stash_cancel[k]) begin
        if (!stash_waits(k)) fail($sformatf("testbench cancel for tracker %0d", k));
        else begin
          stash_lost(k, t);
          n_stash_cancel++;
          plan_second(k, t);
        end
      end
    end
    // The counters' pulses follow the accepted reply by a cycle
    if (stash_kept != exp_kept_r || stash_dropped != exp_dropped_r) begin
      fail($sformatf("stash pulses kept %0d dropped %0d, expected %0d %0d", stash_kept,
                     stash_dropped, exp_kept_r, exp_dropped_r));
    end
    exp_kept_r = exp_kept;
    exp_dropped_r = exp_dropped;

    // A reply error takes the error record from a timeout
    if (exp_rsp_rec) exp_to_rec = -1;

    // Pass taken into D0
    direct_take = -1;
    took_v[1] = took_v[0];
    took_set[1] = took_set[0];
    took_v[0] = pass_valid && pass_ready;
    took_set[0] = set_of(pass.addr);
    if (pass_valid && pass_ready && alloc_valid && pass.trk == alloc_tracker) begin
      // Straight from the allocation register, before its compare decides.
      // The tracker is written at the end of this cycle.
      direct_take = int'(alloc_tracker);
      if (pass.kind != PASS_LOOKUP || pass.op != alloc.op || pass.src != alloc.src ||
          pass.txn != alloc.txn || pass.addr != alloc.addr || pass.amo != alloc.amo ||
          pass.dword != alloc.dword || pass.bad_addr || pass.hint != alloc.hint) begin
        fail($sformatf("pass fields of new tracker %0d", direct_take));
      end
      exp_pass_bad = model_bad(alloc.addr);
      pipe_q.push_back('{at: t + 3, p: pass, taken: t});
    end else if (pass_valid && pass_ready) begin
      int k;
      k = int'(pass.trk);
      if (k >= TRACKERS || !m[k].live) fail($sformatf("pass of free tracker %0d", k));
      else begin
        bit from_alloc;
        // A first lookup that went into the candidate from the allocation
        // register carries its bad address flag a cycle later
        from_alloc = m[k].doomed || (m[k].first_open && first_presented[k] == 1);
        if (pass.op != m[k].op || pass.src != m[k].src || pass.txn != m[k].txn ||
            pass.addr != m[k].addr || pass.amo != m[k].amo || pass.dword != m[k].dword ||
            pass.hint != m[k].hint || pass.bad_addr != (m[k].bad && !from_alloc) ||
            pass.ahead != m[k].ahead) begin
          fail($sformatf("pass fields of tracker %0d", k));
        end
        if (m[k].ahead && !m[k].full) fail($sformatf("pass of tracker %0d before its line", k));
        exp_pass_bad = from_alloc && m[k].bad;
        if (m[k].doomed) begin
          // Taken, then killed
          if (pass.kind != PASS_LOOKUP) fail("doomed pass of another kind");
          m[k].doomed = 0;
          exp_kill = 1;
          m[k].flight = 1;
        end else begin
          if (!m[k].due) fail($sformatf("pass of tracker %0d that asked for none", k));
          else if (pass.kind != m[k].due_kind) fail($sformatf("pass kind of tracker %0d", k));
          if (m[k].flight) fail("second pass in flight");
          if (!at_head(k)) fail($sformatf("tracker %0d passed ahead of its line", k));
          if (pass.kind != PASS_LOOKUP && (pass.owner != m[k].owner || pass.reply != m[k].reply ||
              pass.reply_data != m[k].rdata)) begin
            fail("resolve fields");
          end
          // A recovery recalls every agent of the build and waits for each
          if (pass.kind == PASS_RECOVER) n_recover_all++;
          m[k].first_open = 0;
          m[k].due = 0;
          m[k].flight = 1;
          m[k].flight_kind = pass.kind;
        end
        pipe_q.push_back('{at: t + 3, p: pass, taken: t});
      end
    end

    // D3 decision
    if (act.valid) begin
      int k;
      k = int'(act.trk);
      if (!m[k].flight) fail("decision without a pass");
      if (!at_head(k)) fail($sformatf("decision for tracker %0d not at its line head", k));
      m[k].flight = 0;
      if (act.replay) begin
        n_replay++;
        set_due(k, pass_kind_e'(m[k].flight_kind), t + 1);
      end else if (act.park) begin
        n_park++;
        if (act.mem_rd) begin
          if (m[k].ahead || m[k].full) fail($sformatf("tracker %0d read ahead twice", k));
          m[k].ahead = 1;
          n_ahead++;
        end
        m[k].park_on  = act.park_on;
        m[k].park_set = int'(act.park_set) % SETS;
        m[k].park_way = int'(act.park_way);
        if (wake_hit(
                k,
                install_valid,
                int'(install_set) % SETS,
                int'(install_way),
                way_free_valid,
                int'(way_free_set) % SETS,
                vcrd_free
            )) begin
          if (act.mem_rd) m[k].ahead_wait = 1;
          else set_due(k, pass_kind_e'(m[k].flight_kind), t + 1);
        end else begin
          m[k].parked = 1;
        end
      end else begin
        m[k].need = m[k].need | act.need;
        m[k].error |= act.error;
        if (act.ahead_drop != m[k].ahead && act.ahead_drop)
          fail($sformatf("tracker %0d drops a line it did not read ahead", k));
        if (act.ahead_drop) m[k].full = 0;
        m[k].ahead = 0;
        // The RESOLVE after a drop has left D3
        if (stash_drop_before[k]) begin
          m[k].stash_drop = 0;
          stash_settled(k);
        end
        if (act.fwd_valid) begin
          m[k].fwd_need = 1;
          m[k].fwd_done = evt_fwd[k];
        end
        if (act.rsp_valid) begin
          m[k].rsp_need = 1;
          m[k].rsp_done = evt_rsp[k];
        end
        if (act.need.replies || act.recover) begin
          m[k].rphase = 1;
          m[k].pending = act.reply_from & ALL_AGENTS;
          if (act.fwd_op == FWD_INV && $countones(act.reply_from) > 4) n_group_inv++;
          m[k].owner = '0;
          m[k].reply = RSP_RETRY;
          m[k].rdata = 0;
          m[k].io_answered = 0;
          m[k].beat_from = '0;
          m[k].beat_low = '0;
          m[k].low_owed = '0;
          m[k].recover = act.recover;
          m[k].rkind = (act.recover || act.fwd_op == FWD_RECALL) ? RK_RECALL :
              (act.fwd_op == FWD_INV) ? RK_INV : RK_OWNER;
          if (act.recover) n_recover++;
        end
        if (m[k].flight_kind == PASS_RECOVER) m[k].relook = (m[k].op != OP_RECOVER);
        if (m[k].flight_kind == PASS_RESOLVE) n_resolve++;
      end
    end

    // Parked passes woken
    for (int k = 0; k < TRACKERS; k++) begin
      if (m[k].live && m[k].parked && !(act.valid && int'(act.trk) == k) && wake_hit(
              k,
              install_valid,
              int'(install_set) % SETS,
              int'(install_way),
              way_free_valid,
              int'(way_free_set) % SETS,
              vcrd_free
          )) begin
        m[k].parked = 0;
        if (m[k].ahead && !m[k].full) m[k].ahead_wait = 1;
        else set_due(k, pass_kind_e'(m[k].flight_kind), t + 1);
      end
      // The replay after a read ahead goes once the line is in
      if (m[k].live && m[k].ahead_wait && m[k].full && !(act.valid && int'(act.trk) == k)) begin
        m[k].ahead_wait = 0;
        set_due(k, pass_kind_e'(m[k].flight_kind), t + 1);
        n_ahead_waited++;
      end
    end

    // Every reply in, and the end of a recovery
    relooked = 0;
    for (int k = 0; k < TRACKERS; k++) begin
      if (m[k].live && m[k].rphase && m[k].pending == '0 && !m[k].flight && !m[k].due) begin
        m[k].rphase = 0;
        set_due(k, m[k].recover ? PASS_RECOVER : PASS_RESOLVE, t + 1);
        m[k].recover = 0;
      end
      // One a cycle, lowest first, never beside an allocation
      if (m[k].live && m[k].relook && s_met[k] && !m[k].flight && !m[k].due && !m[k].rphase &&
          !m[k].parked && !(act.valid && int'(act.trk) == k) && !pick && !relooked) begin
        relooked = 1;
        m[k].relook = 0;
        // An I/O write keeps its own bytes, every other slot is emptied
        if (!(clear_valid || keep_valid) || int'(clear_trk) != k ||
            keep_valid != (m[k].op inside {OP_IO_WR_FULL, OP_IO_WR_PART}) ||
            (clear_valid && keep_valid)) begin
          fail($sformatf("look-up after recovery of tracker %0d (op %0d): clear %0d keep %0d trk %0d",
                         k, m[k].op, clear_valid, keep_valid, clear_trk));
        end
        if (keep_valid) n_relook_kept++;
        set_due(k, PASS_LOOKUP, t + 1);
        m[k].need.mem_wr = 0;
        m[k].wr = 0;
        // The slot is emptied, so the look-up waits for a line of its own
        m[k].full = 0;
        m[k].rdata = 0;
        m[k].io_answered = 0;
        m[k].datin = 0;
        m[k].low_any = 0;
        m[k].beat_low = '0;
        m[k].low_owed = '0;
        w_full[k] = 0;
        n_relook++;
        for (int i = 0; i < ev_q.size(); i++) begin
          if (ev_q[i].trk == k && ev_q[i].kind == EV_FULL) begin
            ev_q.delete(i);
            i--;
          end
        end
        drop_beats(k);
      end
    end
    if (!relooked && (clear_valid || keep_valid)) fail("slot emptied with no look-up after recovery");

    // Allocation register, and the pick of the next one
    if (pick && !alloc_avail) fail("pick while no tracker is free");
    if (alloc_valid) begin
      int k;
      k = int'(alloc_tracker);
      n_alloc++;
      if (k >= TRACKERS || m[k].live) fail($sformatf("tracker %0d allocated twice", k));
      else begin
        m[k] = '{default: 0};
        m[k].live = 1;
        m[k].alloc_cycle = t;
        m[k].op = alloc.op;
        m[k].src = alloc.src;
        m[k].txn = alloc.txn;
        m[k].addr = alloc.addr;
        m[k].amo = alloc.amo;
        m[k].dword = alloc.dword;
        m[k].pool = alloc.pool;
        m[k].hint = alloc.hint;
        m[k].bad = model_bad(alloc.addr);
        if (m[k].bad) n_bad++;
        m[k].need.io = alloc.op inside {OP_IO_READ, OP_IO_WR_FULL, OP_IO_WR_PART};
        m[k].first_open = 1;
        m[k].stamp = tick_at(t);
        set_due(k, PASS_LOOKUP, t + 1);
        first_presented[k] = 0;
        if (direct_take == k) begin
          m[k].first_open = 0;
          m[k].due = 0;
          m[k].flight = 1;
          m[k].flight_kind = PASS_LOOKUP;
          first_take = k;
        end
        w_full[k] = 0;
        w_opnd[k] = 0;
        w_cack[k] = 0;
        w_recovered[k] = 0;
        // Some slots fill, and some operands arrive, before any decision
        if ($urandom_range(99) < 20) begin
          w_full[k] = 1;
          sched(t + longint'($urandom_range(20, 1)), EV_FULL, k);
        end
        if (alloc.op == OP_ATOMIC && $urandom_range(1) == 0) begin
          w_opnd[k] = 1;
          sched(t + longint'($urandom_range(20, 1)), EV_OPND, k);
        end
      end
    end

    for (int k = 0; k < TRACKERS; k++) begin
      p_comp[k] = s_comp[k];
      p_amo[k]  = s_amo[k];
      p_io[k]   = s_io[k];
    end
  endtask


  task automatic step();
    @(negedge clk);
    rst_n = rst_n_want;
    drive();
    #1;
    model_step();
    pick_held = rst_n && pick;
    pick_req_held = pick_req;
    pick_trk_held = alloc_trk;
    if (pick) last_addr = pick_req.addr;
    if (!rst_n) out_of_reset = 0;
    else if (out_of_reset < 3) out_of_reset++;
    cycle++;
  endtask

  // -----------------------------------------------------------------------
  // Test sequence
  // -----------------------------------------------------------------------
  int unsigned cycles = 40000;

  function automatic bit all_free();
    for (int k = 0; k < TRACKERS; k++) begin
      if (m[k].live) return 0;
    end
    return 1;
  endfunction

  function automatic void make_lines();
    int n;
    longint unsigned blocks;
    longint unsigned carve_first;
    blocks = longint'(cfg.dir_blocks);
    carve_first = longint'(cfg.dir_base) / 64;
    n = 0;
    while (n < N_GOOD) begin
      longint unsigned idx;
      bit [2:0] hash;
      idx = longint'($urandom_range(int'(blocks * 16 - 1)));
      if (idx >= carve_first && idx < carve_first + blocks) continue;
      hash = hash_of(idx);
      lines[n] = line_addr_t'({idx[38:0], hash});
      n++;
    end
    // Another slice's line, a line past the directory, one in the carve-out
    lines[N_GOOD] = lines[0] ^ line_addr_t'(1);
    begin
      longint unsigned idx;
      bit [2:0] hash;
      idx = blocks * 16 + 5;
      hash = hash_of(idx);
      lines[N_GOOD+1] = line_addr_t'({idx[38:0], hash});
      idx = carve_first + 3;
      hash = hash_of(idx);
      lines[N_GOOD+2] = line_addr_t'({idx[38:0], hash});
    end
  endfunction

  initial begin
    // At 64 agents a beat dropped while other agents still owe data is rare
    // enough that 40,000 cycles often miss it
    if (!$value$plusargs("cycles=%d", cycles)) cycles = COARSE ? 80000 : 40000;
    if (!$value$plusargs("overtake=%d", overtake_pct)) overtake_pct = 0;
    rst_n = 0;
    cfg = '0;
    cfg.enable = 1;
    cfg.dir_blocks = 32'($urandom_range(4096, 1024));
    cfg.dir_base = axi_addr_t'(longint'($urandom_range(int'(cfg.dir_blocks) * 8)) * 64);
    cfg.slice = 3'($urandom_range(7));
    cfg.hash0 = lidx_t'({$urandom(), $urandom()});
    cfg.hash1 = lidx_t'({$urandom(), $urandom()});
    cfg.hash2 = lidx_t'({$urandom(), $urandom()});
    cfg.timeout = 16'($urandom_range(3, 1));
    make_lines();
    $display("config: agents %0d trackers %0d sets %0d timeout %0d dir blocks %0d", AGENTS,
             TRACKERS, SETS, cfg.timeout, cfg.dir_blocks);
    model_reset();
    env_reset();

    rst_n_want = 0;
    repeat (3) step();
    rst_n_want = 1;

    for (int unsigned c = 0; c < cycles; c++) begin
      if (c % 3000 == 0) begin
        alloc_pct = $urandom_range(10, 90);
        ready_pct = $urandom_range(30, 100);
      end
      if (c == cycles / 2) begin
        // Reset under traffic
        rst_n_want = 0;
        repeat (3) step();
        rst_n_want = 1;
      end
      step();
    end

    // Drain
    gen_on = 0;
    bad_rsp_pct = 0;
    ready_pct = 90;
    begin
      int unsigned waited;
      waited = 0;
      while (!all_free() && waited < 30000) begin
        step();
        waited++;
      end
      if (!all_free()) begin
        fail("trackers left after the drain");
        for (int k = 0; k < TRACKERS; k++) begin
          if (m[k].live) begin
            $display(
                "  tracker %0d op %0d wait %0d due %0d flight %0d parked %0d rphase %0d relook %0d need %b",
                k, m[k].op, m[k].wait_pred, m[k].due, m[k].flight, m[k].parked, m[k].rphase,
                m[k].relook, m[k].need);
          end
        end
      end
    end
    repeat (10) step();

    // Coverage goals, each to be hit at least once
    goal("chain", n_chain);
    goal("kill", n_kill);
    goal("same_cycle", n_same_cycle);
    goal("bypass", n_bypass);
    goal("park_same", n_park_same);
    goal("replay", n_replay);
    goal("recover", n_recover);
    goal("resolve", n_resolve);
    goal("amo", n_amo);
    goal("io", n_io);
    goal("rsp_err", n_rsp_err);
    goal("timeout", n_timeout);
    goal("bad", n_bad);
    goal("doomed", n_doomed);
    goal("relook", n_relook);
    goal("timeout_multi", n_timeout_multi);
    goal("late_owner_one", n_late_owner_one);
    goal("late_owner_both", n_late_owner_both);
    goal("late_recall_one", n_late_recall_one);
    goal("late_recall_both", n_late_recall_both);
    goal("io_data_clean", n_io_data_clean);
    goal("beat_drop_owner", n_beat_drop_owner);
    goal("beat_drop_recall", n_beat_drop_recall);
    goal("beat_drop_owed", n_beat_drop_owed);
    goal("beat_with_kept", n_beat_with_kept);
    goal("stray_not_owed", n_stray_not_owed);
    goal("stray_not_owner", n_stray_not_owner);
    goal("direct", n_direct);
    goal("new_busy", n_new_busy);
    goal("back_to_back", n_back_to_back);
    goal("bad_alone", n_bad_alone);
    goal("stash_final", n_stash_final);
    goal("stash_kept", n_stash_kept);
    goal("stash_dropped", n_stash_dropped);
    goal("stash_cancel", n_stash_cancel);
    goal("stash_wrong_agent", n_stash_wrong_agent);
    goal("stash_not_waiting", n_stash_not_waiting);
    goal("stash_wrong_trk", n_stash_wrong_trk);
    goal("stash_second", n_stash_second);
    goal("io_before_stash", n_io_before_stash);
    goal("io_during_drop", n_io_during_drop);
    goal("stash_wr_late_kept", n_stash_wr_late_kept);
    goal("stash_wr_late_dropped", n_stash_wr_late_dropped);
    goal("stash_reply_last", n_stash_reply_last);
    goal("stash_chain", n_stash_chain);
    goal("phase14", n_phase14);
    goal("recover_all", n_recover_all);
    goal("ahead", n_ahead);
    goal("ahead_used", n_ahead_used);
    goal("ahead_drop", n_ahead_drop);
    goal("ahead_waited", n_ahead_waited);
    if (COARSE) begin
      goal("group_inv", n_group_inv);
      goal("inv_requester", n_inv_requester);
    end
    begin
      string missed;
      string thin;
      missed = "";
      thin = "";
      foreach (goal_hits[i]) begin
        if (goal_hits[i] == 0) missed = {missed, " ", goal_names[i]};
        else if (goal_hits[i] < 3) thin = {thin, $sformatf(" %s %0d", goal_names[i], goal_hits[i])};
      end
      $display("coverage goals %0d, hit fewer than 3 times:%s", goal_hits.size(),
               (thin == "") ? " none" : thin);
      if (missed != "") fail({"coverage goal missed:", missed});
    end
    $display(
        "allocs %0d frees %0d chained %0d kills %0d (doomed %0d) same-cycle tail %0d bypass %0d",
        n_alloc, n_free, n_chain, n_kill, n_doomed, n_same_cycle, n_bypass);
    $display("parks %0d (woken at once %0d) replays %0d recoveries %0d resolves %0d", n_park,
             n_park_same, n_replay, n_recover, n_resolve);
    $display("lines read ahead %0d, used %0d, dropped %0d, replays held for the line %0d",
             n_ahead, n_ahead_used, n_ahead_drop, n_ahead_waited);
    $display("atomics %0d io %0d reply errors %0d bad addresses %0d relooks %0d (I/O writes %0d)",
             n_amo, n_io, n_rsp_err, n_bad, n_relook, n_relook_kept);
    $display("lookups offered from the allocation register %0d, same line back to back %0d",
             n_direct, n_back_to_back);
    $display("new lookups kept out of the candidate by a busy set %0d", n_new_busy);
    $display("bad lines checked beside a live tracker of the same line %0d", n_bad_alone);
    $display("timeouts counted %0d (several in a cycle %0d times) recorded %0d", n_timeout_count,
             n_timeout_multi, n_timeout);
    $display("clean replies taken as data: owner %0d after one beat, %0d after both, recall %0d, %0d",
             n_late_owner_one, n_late_owner_both, n_late_recall_one, n_late_recall_both);
    $display("I/O read replies with data ahead %0d", n_io_data_clean);
    $display("beats beside a clean reply: dropped owner %0d recall %0d, data still owed %0d, kept %0d",
             n_beat_drop_owner, n_beat_drop_recall, n_beat_drop_owed, n_beat_with_kept);
    $display("stray beats from an agent owing no reply %0d, beside another agent's data %0d",
             n_stray_not_owed, n_stray_not_owner);
    $display("planned beats refused because their agent owed no data by then %0d", n_beat_refused);
    $display("beats 1 taken ahead of their agent's beat 0 %0d, completions on another agent's beat 0 %0d",
             n_beat_overtake, n_low_other);
    $display("stashes %0d: kept %0d dropped %0d cancelled %0d, phase 14 records %0d",
             n_stash_final, n_stash_kept, n_stash_dropped, n_stash_cancel, n_phase14);
    $display(
        "stray stash replies: wrong agent %0d, none awaited %0d (second %0d), wrong tracker %0d",
        n_stash_wrong_agent, n_stash_not_waiting, n_stash_second, n_stash_wrong_trk);
    $display("I/O released before the stash reply %0d, during the drop's RESOLVE %0d",
             n_io_before_stash, n_io_during_drop);
    $display("stash completions held by the memory write: kept %0d dropped %0d, by the reply %0d",
             n_stash_wr_late_kept, n_stash_wr_late_dropped, n_stash_reply_last);
    $display("chained requests woken by a stash tracker %0d", n_stash_chain);
    $display("RECOVER passes after every agent %0d, home INV to groups %0d, atomic's own INV_ACK %0d",
             n_recover_all, n_group_inv, n_inv_requester);
    if (errors == 0) $display("PASS tb_tt (%0d cycles)", cycle);
    else $display("FAIL tb_tt: %0d errors", errors);
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1, "tb_tt failed");
  end

endmodule
