// Behavioral MESI caching agent with its own cache, following the agent
// rules of the interface: one request per line, forwards answered in every
// state, retried requests resent only with a grant, RSP and DATA sunk, and
// every DATA_STASH answered, dropped while the line has a request out.

// One operation asked by a test, with what happened to it
class hn_op;
  int id;
  int agent;
  aop_e kind;
  line_addr_t line = '0;
  dword_idx_t dword = '0;
  logic [63:0] value = '0;  // store value or atomic operand
  logic [63:0] compare = '0;  // CAS compare value
  amo_op_e amo = AMO_ADD;
  qos_t qos = '0;
  req_op_e raw_op = REQ_GETS;  // AOP_RAW only
  bit mark_granted;  // sent marked granted although no grant is held

  bit done;
  bit error;  // answered with ERROR
  bit poison;  // the data came marked as poisoned
  logic [63:0] result = '0;  // loaded or old value
  string how = "";  // hit, DATA_S, DATA_E, OWNER, OWNER_DIRTY, UPG_ACK, DBID, WB_ACK, SILENT
  int trk = -1;  // home tracker named by the fill or the DBID
  int acks;
  int retries;
  int dbids;
  int operands;
  longint t_start;
  longint t_done;
  cstate_e final_state;
endclass

// A DATA_STASH this agent took, with its answer
class hn_stash_in;
  line_addr_t line;
  int trk;
  bit [1:0] beats;
  line_data_t data;
  bit kept;
  string why;  // reason for a drop
  bit busy_retried;  // dropped for a retried request
  longint t_first;
  longint t_done;
endclass

// One request in flight from the agent
class hn_req;
  int txn;
  req_op_e op;
  line_addr_t line;
  qos_t qos;
  hn_op op_h;
  longint t_start;
  bit wd_fired;

  bit waiting_grant;
  trk_t trk = '0;
  bit [1:0] beats = '0;
  line_data_t data = '0;
  dat_op_e fill = DAT_DATA_S;
  bit dirty;
  bit poison;
  int acks_exp = -1;
  int acks_got;
  bit upg_ack;
  bit lost;  // invalidated while an UPGRADE was in flight
  bit operand_sent;
  bit resent;  // sent again with a grant, so never retried
  longint t_grant;  // the CRD_GRANT it was resent with came in
  bit evict_slot;  // held in the agent's eviction slots
endclass

class hn_agent;
  int id;
  hn_cfg cfg;
  hn_checker chk;
  hn_rng rng;
  longint now;

  // Cache
  cstate_e st[line_addr_t];
  line_data_t dat[line_addr_t];

  // Requests
  hn_req busy[line_addr_t];
  hn_req by_txn[int];
  hn_req retried[$];
  rsp_msg_t kept_grants[$];  // CRD_GRANTs that came before their RETRY
  longint kept_grants_t[$];
  hn_op ops[$];
  int txn_next;
  int outstanding;
  int outstanding_evictions;

  // To the home, each with the cycle it may leave
  req_msg_t req_q[$];
  rsp_msg_t rsp_q[$];
  longint rsp_q_t[$];
  dat_msg_t dat_q[$];
  longint dat_q_t[$];

  // To other agents
  rsp_msg_t a2a_rsp_q[$];
  dat_msg_t a2a_dat_q[$];

  // Inbound, each with the cycle it may be taken
  fwd_msg_t fwd_in[$];
  longint fwd_in_t[$];
  rsp_msg_t rsp_in[$];
  longint rsp_in_t[$];
  dat_msg_t dat_in[$];
  longint dat_in_t[$];
  rsp_msg_t a2a_rsp_in[$];
  longint a2a_rsp_in_t[$];
  dat_msg_t a2a_dat_in[$];
  longint a2a_dat_in_t[$];

  // DATA_STASH beats with the line the testbench took them for, and the
  // answers held back before they join the RSP queue
  dat_msg_t stash_in[$];
  longint stash_in_t[$];
  line_addr_t stash_in_line[$];
  bit stash_in_known[$];
  hn_stash_in stash_open[int];  // by tracker, first beat in
  hn_stash_in stashes[$];  // answered, oldest first
  rsp_msg_t stash_rsp[$];
  longint stash_rsp_t[$];

  // Credits the home granted us, per channel
  int crd_req;
  int crd_rsp;
  int crd_dat;
  // Credits still to grant to the home, and credits the home holds
  int give_fwd;
  int give_rsp;
  int give_dat;
  int room_fwd;
  int room_rsp;
  int room_dat;

  // Counters
  int n_req;
  int n_retry;
  int n_grant;
  int n_grant_kept;
  int n_grant_amo;
  int n_evict;  // PUTX and EJECT sent
  int n_fills;  // requests completed with data or UPG_ACK
  longint fill_slot_cycles;  // their cycles from sending to completion
  bit hold_req;  // tests may keep requests from leaving for a while
  bit resend_first;  // a resend overtakes requests not yet sent

  // Stash answers: keep at random with stash_keep_pct, or always
  // (stash_force 1) or never (0) where the rules allow a keep. A full
  // cache makes room for a kept line by evicting another. Tests may delay
  // taking the beats and sending the answer.
  int stash_keep_pct;
  int stash_force = -1;
  int stash_take_delay;
  int stash_reply_delay;
  bit stash_evict_kept;  // store to a kept line and evict it at once
  int n_stash_kept;
  int n_stash_dropped;
  int n_stash_busy;  // dropped for a request or eviction outstanding
  int n_stash_by_chance;
  int n_stash_no_room;  // every line held has a request out
  int n_stash_victims;  // evictions started to make room
  int n_stash_met;  // forwards that found a kept line still held
  int n_stash_evicted;  // kept lines written back by the agent
  bit from_stash[line_addr_t];  // lines held since a kept stash

  // Tests may hold forwards of one kind back until a cycle, poison one
  // beat of the next write-back (-1 for none) and poison the next OPERAND
  fwd_op_e hold_fwd_op = FWD_INV;
  longint hold_fwd_until;
  int poison_wb_beat = -1;
  bit poison_operand;

  // Tests may hold one kind of RSP back until a cycle while others pass
  rsp_op_e hold_rsp_op = RSP_RETRY;
  longint hold_rsp_until;
  rsp_msg_t held_rsp[$];

  // Tests may have the next answer of this agent as an owner break the
  // agent rules: a clean reply between the two write-back beats of a
  // FWD_GETS or FWD_GET_INSTR answer in M, RECALL_ACK after this many
  // beats of its dirty data (-1 keeps the rules), or a clean reply to
  // either in the cycle of its first beat. Each is used once.
  bit clean_between_beats;
  int recall_ack_after = -1;
  bit clean_with_first_beat;
  int order_gap = 4;  // cycles between two ordered messages

  // The same with the beats at fixed cycles around the clean reply: the
  // first beat timed_beat_lag cycles after the reply (negative: before
  // it) and the second timed_beat_gap cycles after the first. Used once.
  bit timed_clean_reply;
  int timed_beat_lag;
  int timed_beat_gap = 1;

  // Tests may have this agent send beat 1 of every write-back line first
  // and beat 0 this many cycles later, which no agent rule forbids. -1
  // keeps beat 0 first.
  int beat0_lag = -1;

  // Messages to the home that must reach it in order across the RSP and
  // DATA channels, each queued once the one before it has been taken
  typedef struct {
    bit is_rsp;
    bit with_next;  // queued in the same cycle as the next one
    rsp_msg_t rsp;
    dat_msg_t dat;
  } ordered_t;
  ordered_t ordered[$];
  ordered_t ordered_out[$];  // queued, maybe not yet taken

  function new(int i, hn_cfg c, hn_checker k, longint unsigned seed);
    id  = i;
    cfg = c;
    chk = k;
    rng = new(seed + 64'(i) * 64'h1000_0001);
    stash_keep_pct = c.stash_keep_pct;
    reset();
  endfunction

  function void reset();
    st.delete();
    dat.delete();
    from_stash.delete();
    busy.delete();
    by_txn.delete();
    retried.delete();
    kept_grants.delete();
    kept_grants_t.delete();
    foreach (ops[i]) begin
      ops[i].done  = 1;
      ops[i].error = 1;
      ops[i].how   = "RESET";
    end
    ops.delete();
    outstanding = 0;
    outstanding_evictions = 0;
    req_q.delete();
    rsp_q.delete();
    rsp_q_t.delete();
    dat_q.delete();
    dat_q_t.delete();
    a2a_rsp_q.delete();
    a2a_dat_q.delete();
    fwd_in.delete();
    fwd_in_t.delete();
    rsp_in.delete();
    rsp_in_t.delete();
    dat_in.delete();
    dat_in_t.delete();
    a2a_rsp_in.delete();
    a2a_rsp_in_t.delete();
    a2a_dat_in.delete();
    a2a_dat_in_t.delete();
    stash_in.delete();
    stash_in_t.delete();
    stash_in_line.delete();
    stash_in_known.delete();
    stash_open.delete();
    stash_rsp.delete();
    stash_rsp_t.delete();
    stash_force = -1;
    stash_take_delay = 0;
    stash_reply_delay = 0;
    stash_evict_kept = 0;
    hold_fwd_until = 0;
    poison_wb_beat = -1;
    poison_operand = 0;
    crd_req = 0;
    crd_rsp = 0;
    crd_dat = 0;
    give_fwd = 0;
    give_rsp = 0;
    give_dat = 0;
    room_fwd = 0;
    room_rsp = 0;
    room_dat = 0;
    hold_req = 0;
    hold_rsp_until = 0;
    held_rsp.delete();
    clean_between_beats = 0;
    recall_ack_after = -1;
    clean_with_first_beat = 0;
    timed_clean_reply = 0;
    beat0_lag = -1;
    ordered.delete();
    ordered_out.delete();
  endfunction

  // Outbound credits granted to the home once reset has ended
  function void grant_initial();
    give_fwd = cfg.out_credits;
    give_rsp = cfg.out_credits;
    give_dat = cfg.out_credits;
  endfunction

  function string name();
    return $sformatf("agent %0d", id);
  endfunction

  function cstate_e state(line_addr_t line);
    return st.exists(line) ? st[line] : CS_I;
  endfunction

  function void set_st(line_addr_t line, cstate_e cs);
    if (cs == CS_I) begin
      st.delete(line);
      dat.delete(line);
      from_stash.delete(line);
    end else begin
      st[line] = cs;
    end
    chk.set_state(id, line, cs);
  endfunction

  function bit idle();
    return ops.size() == 0 && by_txn.size() == 0 && req_q.size() == 0 && rsp_q.size() == 0 &&
        dat_q.size() == 0 && a2a_rsp_q.size() == 0 && a2a_dat_q.size() == 0 &&
        fwd_in.size() == 0 && rsp_in.size() == 0 && dat_in.size() == 0 && held_rsp.size() == 0 &&
        a2a_rsp_in.size() == 0 && a2a_dat_in.size() == 0 && ordered.size() == 0 &&
        stash_in.size() == 0 && stash_open.size() == 0 && stash_rsp.size() == 0;
  endfunction

  function void push(hn_op op);
    op.agent   = id;
    op.t_start = now;
    ops.push_back(op);
  endfunction

  // ---------------------------------------------------------------------
  // Sending
  // ---------------------------------------------------------------------
  function int alloc_txn();
    for (int i = 0; i < 256; i++) begin
      int t;
      t = (txn_next + i) % 256;
      if (!by_txn.exists(t)) begin
        txn_next = (t + 1) % 256;
        return t;
      end
    end
    return -1;
  endfunction

  function void send_req(hn_req r, bit granted);
    req_msg_t m;
    m = '0;
    m.op = r.op;
    m.src = agent_t'(id);
    m.txn = txn_t'(r.txn);
    m.addr = r.line;
    m.qos = r.qos;
    m.granted = granted;
    if (r.op_h != null) begin
      m.amo   = r.op_h.amo;
      m.dword = r.op_h.dword;
    end
    req_q.push_back(m);
    n_req++;
  endfunction

  function void send_rsp(rsp_op_e op, int txn, trk_t trk);
    rsp_msg_t m;
    m = '0;
    m.op = op;
    m.src = agent_t'(id);
    m.txn = txn_t'(txn);
    m.trk = trk;
    rsp_q.push_back(m);
    rsp_q_t.push_back(now + 64'(cfg.out_delay[id]));
  endfunction

  function void send_dat(dat_op_e op, int txn, trk_t trk, bit beat, beat_t d);
    dat_msg_t m;
    m = '0;
    m.op = op;
    m.src = agent_t'(id);
    m.txn = txn_t'(txn);
    m.trk = trk;
    m.beat = beat;
    m.data = d;
    dat_q.push_back(m);
    dat_q_t.push_back(now + 64'(cfg.out_delay[id]));
  endfunction

  function void send_wb_line(int txn, trk_t trk, line_data_t d);
    if (beat0_lag >= 0) begin
      send_dat(DAT_WB_DATA, txn, trk, 1'b1, d[BEAT_W+:BEAT_W]);
      send_dat(DAT_WB_DATA, txn, trk, 1'b0, d[0+:BEAT_W]);
      dat_q_t[$] = dat_q_t[$] + 64'(beat0_lag);
      chk.note($sformatf("%s sends beat 1 of tracker %0d first, beat 0 %0d cycles later", name(),
                         trk, beat0_lag));
    end else begin
      send_dat(DAT_WB_DATA, txn, trk, 1'b0, d[0+:BEAT_W]);
      send_dat(DAT_WB_DATA, txn, trk, 1'b1, d[BEAT_W+:BEAT_W]);
    end
    if (poison_wb_beat >= 0) begin
      if (dat_q[dat_q.size()-1].beat == 1'(poison_wb_beat)) dat_q[dat_q.size()-1].poison = 1'b1;
      else dat_q[dat_q.size()-2].poison = 1'b1;
      chk.note($sformatf("%s poisons beat %0d of its write-back", name(), poison_wb_beat));
      poison_wb_beat = -1;
    end
  endfunction

  // Ordered sends
  function void order_rsp(rsp_op_e op, int txn, trk_t trk);
    ordered_t o;
    o = '{default: '0};
    o.is_rsp = 1;
    o.rsp.op = op;
    o.rsp.src = agent_t'(id);
    o.rsp.txn = txn_t'(txn);
    o.rsp.trk = trk;
    ordered.push_back(o);
  endfunction

  function void order_wb_beat(int txn, trk_t trk, line_data_t d, int beat);
    ordered_t o;
    o = '{default: '0};
    o.dat.op = DAT_WB_DATA;
    o.dat.src = agent_t'(id);
    o.dat.txn = txn_t'(txn);
    o.dat.trk = trk;
    o.dat.beat = beat[0];
    o.dat.data = d[beat*BEAT_W+:BEAT_W];
    ordered.push_back(o);
  endfunction

  // The ordered messages queued last are taken once they left their queues
  function bit ordered_taken();
    foreach (ordered_out[k]) begin
      if (ordered_out[k].is_rsp) begin
        foreach (rsp_q[i]) if (rsp_q[i] == ordered_out[k].rsp) return 0;
      end else begin
        foreach (dat_q[i]) if (dat_q[i] == ordered_out[k].dat) return 0;
      end
    end
    return 1;
  endfunction

  function void send_ordered();
    ordered_t o;
    if (ordered.size() == 0 || !ordered_taken()) return;
    ordered_out.delete();
    do begin
      o = ordered.pop_front();
      if (o.is_rsp) begin
        rsp_q.push_back(o.rsp);
        rsp_q_t.push_back(now + 64'(order_gap));
      end else begin
        dat_q.push_back(o.dat);
        dat_q_t.push_back(now + 64'(order_gap));
      end
      ordered_out.push_back(o);
    end while (o.with_next && ordered.size() > 0);
  endfunction

  // Beats of the write-back, the reply, then the rest of the beats
  function void order_reply_in_data(rsp_op_e op, int txn, trk_t trk, line_data_t d, int ahead);
    for (int b = 0; b < BEATS; b++) begin
      if (b == ahead) order_rsp(op, txn, trk);
      order_wb_beat(txn, trk, d, b);
    end
    if (ahead >= BEATS) order_rsp(op, txn, trk);
    chk.note($sformatf("%s sends %s after %0d write-back beats", name(), op.name(), ahead));
  endfunction

  // The reply queued in the same cycle as the first beat, then the second
  function void order_reply_with_first_beat(rsp_op_e op, int txn, trk_t trk, line_data_t d);
    order_rsp(op, txn, trk);
    ordered[$].with_next = 1;
    for (int b = 0; b < BEATS; b++) order_wb_beat(txn, trk, d, b);
    chk.note($sformatf("%s sends %s with its first write-back beat", name(), op.name()));
  endfunction

  // The reply and both beats queued at once for their own cycles. They
  // reach the home that far apart when nothing else of this agent's is
  // queued ahead of them and no other agent presents in those cycles.
  function void timed_reply_in_data(rsp_op_e op, int txn, trk_t trk, line_data_t d);
    longint reply_at;
    longint beat_at;
    reply_at = now + 64'(cfg.out_delay[id]) + 64'(timed_beat_lag < 0 ? -timed_beat_lag : 0);
    beat_at  = reply_at + 64'(timed_beat_lag);
    send_rsp(op, txn, trk);
    rsp_q_t[$] = reply_at;
    send_wb_line(txn, trk, d);
    dat_q_t[dat_q_t.size()-2] = beat_at;
    dat_q_t[dat_q_t.size()-1] = beat_at + 64'(timed_beat_gap);
    timed_clean_reply = 0;
    chk.note($sformatf("%s sends %s with its first write-back beat %0d cycles after it", name(),
                       op.name(), timed_beat_lag));
  endfunction

  function void send_owner_data(int dst, int txn, trk_t trk, line_data_t d, bit dirty);
    for (int b = 0; b < BEATS; b++) begin
      dat_msg_t m;
      m = '0;
      m.op = DAT_OWNER_DATA;
      m.src = agent_t'(id);
      m.dst = agent_t'(dst);
      m.txn = txn_t'(txn);
      m.trk = trk;
      m.dirty = dirty;
      m.beat = b[0];
      m.data = d[b*BEAT_W+:BEAT_W];
      a2a_dat_q.push_back(m);
    end
  endfunction

  function void send_inv_ack(fwd_msg_t f);
    if (f.to_home) begin
      send_rsp(RSP_INV_ACK, int'(f.txn), f.trk);
    end else begin
      rsp_msg_t m;
      m = '0;
      m.op = RSP_INV_ACK;
      m.src = agent_t'(id);
      m.dst = f.requester;
      m.txn = f.txn;
      m.trk = f.trk;
      a2a_rsp_q.push_back(m);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------
  function hn_req new_req(hn_op op, req_op_e rop);
    hn_req r;
    int t;
    t = alloc_txn();
    if (t < 0) return null;
    r = new();
    r.txn = t;
    r.op = rop;
    r.line = op.line;
    r.qos = op.qos;
    r.op_h = op;
    r.t_start = now;
    r.evict_slot = cfg.evict_slots > 0 && (rop == REQ_PUTX || rop == REQ_EJECT);
    by_txn[t] = r;
    busy[op.line] = r;
    if (r.evict_slot) outstanding_evictions++;
    else outstanding++;
    send_req(r, op.mark_granted);
    chk.note($sformatf("%s sends %s txn %0d line %h", name(), rop.name(), t, op.line));
    return r;
  endfunction

  function void release_req(hn_req r);
    by_txn.delete(r.txn);
    if (busy.exists(r.line) && busy[r.line] == r) busy.delete(r.line);
    if (r.evict_slot) outstanding_evictions--;
    else outstanding--;
  endfunction

  function void complete(hn_op op);
    op.done = 1;
    op.t_done = now;
    op.final_state = state(op.line);
  endfunction

  function logic [63:0] dword_of(line_data_t d, dword_idx_t w);
    return d[int'(w)*64+:64];
  endfunction

  // The load or store itself, on a line the agent can read or write
  function void perform(hn_op op);
    line_addr_t line;
    line = op.line;
    case (op.kind)
      AOP_LOAD, AOP_IFETCH: begin
        chk.check($sformatf("%s load", name()), line, dat[line]);
        op.result = dword_of(dat[line], op.dword);
      end
      AOP_STORE: begin
        if (state(line) != CS_E && state(line) != CS_M) begin
          chk.error($sformatf("%s store to line %h in %s", name(), line, cs_name(state(line))));
          return;
        end
        chk.check($sformatf("%s store", name()), line, dat[line]);
        dat[line][int'(op.dword)*64+:64] = op.value;
        set_st(line, CS_M);
        chk.put(line_index(line), dat[line]);
      end
      default: ;
    endcase
  endfunction

  // A full cache evicts a line it holds before it misses again; 1 when
  // there is room
  function bit make_room(line_addr_t keep);
    line_addr_t cand[$];
    hn_op ev;
    if (cfg.cache_cap == 0 || st.size() < cfg.cache_cap) return 1;
    foreach (st[l]) begin
      if (!busy.exists(l) && l != keep && (st[l] == CS_S || st[l] == CS_E || st[l] == CS_M))
        cand.push_back(l);
    end
    if (cand.size() == 0) return 0;
    ev = new();
    ev.id = -1;
    ev.kind = AOP_EVICT;
    ev.agent = id;
    ev.line = cand[rng.below(cand.size())];
    ev.t_start = now;
    return try_start(ev);
  endfunction

  // An L2 may hold its evictions in a write-back buffer apart from its miss
  // slots
  function bit eviction_room();
    if (cfg.evict_slots > 0) return outstanding_evictions < cfg.evict_slots;
    return outstanding < cfg.max_outstanding;
  endfunction

  // Start an operation if the rules allow it now; 1 when it left the queue
  function bit try_start(hn_op op);
    cstate_e cs;
    cs = state(op.line);
    if (busy.exists(op.line)) return 0;
    if (cs == CS_I && (op.kind == AOP_LOAD || op.kind == AOP_IFETCH || op.kind == AOP_STORE) &&
        outstanding + (cfg.evict_slots > 0 ? 0 : 1) < cfg.max_outstanding && !make_room(
            op.line
        )) begin
      return 0;
    end
    case (op.kind)
      AOP_LOAD, AOP_IFETCH: begin
        if (cs == CS_S || cs == CS_E || cs == CS_M) begin
          op.how = "hit";
          perform(op);
          complete(op);
          return 1;
        end
        if (outstanding >= cfg.max_outstanding) return 0;
        return new_req(op, op.kind == AOP_LOAD ? REQ_GETS : REQ_GET_INSTR) != null;
      end
      AOP_STORE: begin
        if (cs == CS_E || cs == CS_M) begin
          op.how = "hit";
          perform(op);
          complete(op);
          return 1;
        end
        if (outstanding >= cfg.max_outstanding) return 0;
        return new_req(op, cs == CS_S ? REQ_UPGRADE : REQ_GETX) != null;
      end
      AOP_EVICT: begin
        if (cs == CS_I || cs == CS_S) begin
          op.how = (cs == CS_S) ? "SILENT" : "none";
          if (cs == CS_S) set_st(op.line, CS_I);
          complete(op);
          return 1;
        end
        if (!eviction_room()) return 0;
        if (from_stash.exists(op.line)) n_stash_evicted++;
        if (cs == CS_M) begin
          if (new_req(op, REQ_PUTX) == null) return 0;
          set_st(op.line, CS_EVICT_M);
        end else begin
          if (new_req(op, REQ_EJECT) == null) return 0;
          set_st(op.line, CS_EVICT_E);
        end
        n_evict++;
        return 1;
      end
      AOP_ATOMIC: begin
        if (outstanding >= cfg.max_outstanding) return 0;
        return new_req(op, REQ_ATOMIC) != null;
      end
      default: begin  // AOP_RAW
        if (outstanding >= cfg.max_outstanding) return 0;
        return new_req(op, op.raw_op) != null;
      end
    endcase
  endfunction

  // Operations to one line start in order; other lines may go ahead
  function void issue_ops();
    bit blocked [line_addr_t];
    int i;
    int scanned;
    i = 0;
    scanned = 0;
    while (i < ops.size() && scanned < 32) begin
      hn_op op;
      op = ops[i];
      scanned++;
      if (!blocked.exists(op.line) && try_start(op)) begin
        ops.delete(i);
      end else begin
        blocked[op.line] = 1;
        i++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Completion of requests
  // ---------------------------------------------------------------------
  function void try_complete(hn_req r);
    bit have;
    if (r.acks_exp >= 0 && r.acks_got > r.acks_exp) begin
      chk.error($sformatf(
                "%s txn %0d line %h: %0d acks for %0d expected",
                name(),
                r.txn,
                r.line,
                r.acks_got,
                r.acks_exp
                ));
    end
    have = (r.beats == 2'b11) || r.upg_ack;
    if (have && r.acks_exp >= 0 && r.acks_got == r.acks_exp) finish_fill(r);
  endfunction

  function void finish_fill(hn_req r);
    line_addr_t line;
    cstate_e ns;
    line_data_t d;
    string how;
    hn_op op;
    line = r.line;
    op   = r.op_h;
    if (r.upg_ack) begin
      ns  = CS_E;
      d   = dat[line];
      how = "UPG_ACK";
    end else begin
      d = r.data;
      case (r.fill)
        DAT_DATA_S: begin
          ns  = CS_S;
          how = "DATA_S";
        end
        DAT_DATA_E: begin
          ns  = CS_E;
          how = "DATA_E";
        end
        default: begin
          how = r.dirty ? "OWNER_DIRTY" : "OWNER";
          if (r.op == REQ_GETS || r.op == REQ_GET_INSTR) ns = CS_S;
          else ns = r.dirty ? CS_M : CS_E;
        end
      endcase
    end
    if (r.poison) begin
      op.poison = 1;
      if (!chk.poison_ok(line_index(line))) begin
        chk.error($sformatf("%s line %h: poisoned data with no poison injected", name(), line));
      end
    end
    chk.check($sformatf("%s fill (%s)", name(), how), line, d);
    if (cfg.coarse() && (ns == CS_E || ns == CS_M)) chk.owner_check(id, line, how);
    n_fills++;
    fill_slot_cycles += now - r.t_start;
    dat[line] = d;
    set_st(line, ns);
    op.how  = how;
    op.acks = r.acks_exp;
    op.trk  = int'(r.trk);
    if (op.kind != AOP_RAW) perform(op);
    send_rsp(RSP_COMP_ACK, r.txn, r.trk);
    chk.note(
        $sformatf(
        "%s completes txn %0d line %h by %s, %s", name(), r.txn, line, how, cs_name(state(line))));
    release_req(r);
    complete(op);
  endfunction

  function void finish_other(hn_req r, string how);
    hn_op op;
    op = r.op_h;
    op.how = how;
    release_req(r);
    complete(op);
  endfunction

  // ---------------------------------------------------------------------
  // Inbound messages
  // ---------------------------------------------------------------------
  function hn_req find_txn(int txn, string what);
    if (!by_txn.exists(txn)) begin
      chk.error($sformatf("%s: %s for txn %0d, which is not in flight", name(), what, txn));
      return null;
    end
    return by_txn[txn];
  endfunction

  function void on_dat(dat_msg_t m, bit from_home);
    hn_req r;
    bit ok;
    bit first;
    if (int'(m.dst) != id) chk.error($sformatf("%s got data addressed to %0d", name(), m.dst));
    if (m.addr != '0) chk.error($sformatf("%s: %s names line %h", name(), m.op.name(), m.addr));
    r = find_txn(int'(m.txn), m.op.name());
    if (r == null) return;
    if (m.op == DAT_ATOMIC_RESULT) begin
      on_result(r, m);
      return;
    end
    case (m.op)
      DAT_DATA_S: ok = from_home && (r.op == REQ_GETS || r.op == REQ_GET_INSTR);
      DAT_DATA_E: ok = from_home && (r.op == REQ_GETS || r.op == REQ_GETX || r.op == REQ_UPGRADE);
      DAT_OWNER_DATA:
      ok = !from_home && (r.op == REQ_GETS || r.op == REQ_GET_INSTR || r.op == REQ_GETX ||
                          r.op == REQ_UPGRADE);
      default: ok = 0;
    endcase
    if (!ok || r.upg_ack) begin
      chk.error(
          $sformatf(
          "%s txn %0d (%s line %h): unexpected %s", name(), r.txn, r.op.name(), r.line, m.op.name()
          ));
      return;
    end
    if (r.beats[m.beat]) begin
      chk.error($sformatf("%s txn %0d: beat %0d twice", name(), r.txn, m.beat));
      return;
    end
    if (r.beats != 0 && r.fill != m.op) begin
      chk.error($sformatf(
                "%s txn %0d: beats of %s and %s mixed", name(), r.txn, r.fill.name(), m.op.name()));
    end
    first = (r.beats == 2'b00);
    r.beats[m.beat] = 1'b1;
    r.fill = m.op;
    r.data[int'(m.beat)*BEAT_W+:BEAT_W] = m.data;
    r.trk = m.trk;
    r.poison |= m.poison;
    if (m.op == DAT_OWNER_DATA) begin
      if (first) r.dirty = m.dirty;
      else if (r.dirty != m.dirty)
        chk.error($sformatf("%s txn %0d: dirty flag differs", name(), r.txn));
      if (m.dirty && (r.op == REQ_GETS || r.op == REQ_GET_INSTR)) begin
        chk.error($sformatf("%s txn %0d: dirty owner data for %s", name(), r.txn, r.op.name()));
      end
    end
    if (m.op == DAT_DATA_S || m.op == DAT_OWNER_DATA) begin
      if (m.acks != 0)
        chk.error($sformatf("%s txn %0d: %s with ack count %0d", name(), r.txn, m.op.name(), m.acks
                  ));
    end
    if (r.acks_exp >= 0 && r.acks_exp != int'(m.acks) && m.op == DAT_DATA_E) begin
      chk.error($sformatf("%s txn %0d: ack count changed between beats", name(), r.txn));
    end
    r.acks_exp = int'(m.acks);
    try_complete(r);
  endfunction

  function void on_result(hn_req r, dat_msg_t m);
    lidx_t l;
    line_data_t g;
    logic [63:0] old;
    logic [63:0] want;
    hn_op op;
    op = r.op_h;
    l  = line_index(r.line);
    if (r.op != REQ_ATOMIC || !r.operand_sent || m.beat != 1'b0) begin
      chk.error($sformatf("%s txn %0d: unexpected ATOMIC_RESULT", name(), r.txn));
      return;
    end
    if (state(r.line) != CS_I) begin
      chk.error($sformatf(
                "%s line %h: atomic done while the agent still holds the line in %s",
                name(),
                r.line,
                cs_name(
                    state(r.line)
                )
                ));
    end
    old = m.data[63:0];
    op.result = old;
    op.poison = m.poison;
    if (m.poison) begin
      if (!chk.poison_ok(l))
        chk.error($sformatf("%s line %h: poisoned atomic result", name(), r.line));
    end else begin
      g = chk.get(l);
      want = g[int'(op.dword)*64+:64];
      if (old != want) begin
        chk.error($sformatf(
                  "%s atomic %s line %h dword %0d: old value %h, want %h",
                  name(),
                  op.amo.name(),
                  r.line,
                  op.dword,
                  old,
                  want
                  ));
      end
      g[int'(op.dword)*64+:64] = amo_apply(op.amo, want, op.value, op.compare);
      chk.put(l, g);
    end
    send_rsp(RSP_COMP_ACK, r.txn, m.trk);
    finish_other(r, "ATOMIC_RESULT");
  endfunction

  function void on_rsp(rsp_msg_t m);
    hn_req r;
    if (int'(m.dst) != id)
      chk.error($sformatf("%s got %s addressed to %0d", name(), m.op.name(), m.dst));
    if (m.op == RSP_CRD_GRANT) begin
      on_grant(m);
      return;
    end
    r = find_txn(int'(m.txn), m.op.name());
    if (r == null) return;
    case (m.op)
      RSP_RETRY: begin
        if (r.op == REQ_PUTX || r.op == REQ_EJECT || r.waiting_grant || r.resent) begin
          chk.error($sformatf("%s txn %0d: RETRY of %s", name(), r.txn, r.op.name()));
          return;
        end
        r.waiting_grant = 1;
        r.op_h.retries++;
        retried.push_back(r);
        n_retry++;
        use_kept_grant();
      end
      RSP_DBID: begin
        r.op_h.dbids++;
        if (r.op == REQ_PUTX) begin
          r.op_h.trk = int'(m.trk);
          if (state(r.line) != CS_EVICT_M) begin
            chk.error(
                $sformatf(
                "%s txn %0d line %h: DBID after the data was given away", name(), r.txn, r.line));
          end else begin
            send_wb_line(r.txn, m.trk, dat[r.line]);
            set_st(r.line, CS_I);
          end
          finish_other(r, "DBID");
        end else if (r.op == REQ_ATOMIC && !r.operand_sent) begin
          beat_t b;
          b = '0;
          b[63:0] = r.op_h.value;
          b[127:64] = r.op_h.compare;
          send_dat(DAT_OPERAND, r.txn, m.trk, 1'b0, b);
          if (poison_operand) begin
            dat_q[$].poison = 1'b1;
            chk.note($sformatf("%s poisons its OPERAND", name()));
            poison_operand = 0;
          end
          r.op_h.operands++;
          r.op_h.trk = int'(m.trk);
          r.operand_sent = 1;
          r.trk = m.trk;
        end else begin
          chk.error($sformatf("%s txn %0d: unexpected DBID for %s", name(), r.txn, r.op.name()));
        end
      end
      RSP_WB_ACK: begin
        if (r.op != REQ_PUTX && r.op != REQ_EJECT) begin
          chk.error($sformatf("%s txn %0d: WB_ACK for %s", name(), r.txn, r.op.name()));
          return;
        end
        if (state(r.line) == CS_EVICT_M) begin
          chk.error($sformatf(
                    "%s line %h: WB_ACK to a PUTX whose dirty data nobody took", name(), r.line));
        end
        if (state(r.line) != CS_I) set_st(r.line, CS_I);
        finish_other(r, "WB_ACK");
      end
      RSP_UPG_ACK: begin
        if (cfg.coarse()) chk.error($sformatf("%s txn %0d line %h: UPG_ACK in the coarse build",
                                              name(), r.txn, r.line));
        if (r.op != REQ_UPGRADE || r.lost || state(r.line) != CS_S || r.beats != 0) begin
          chk.error($sformatf(
                    "%s txn %0d line %h: UPG_ACK for %s, lost %0d, state %s",
                    name(),
                    r.txn,
                    r.line,
                    r.op.name(),
                    r.lost,
                    cs_name(
                        state(r.line)
                    )
                    ));
          return;
        end
        r.upg_ack = 1;
        r.acks_exp = int'(m.acks);
        r.trk = m.trk;
        try_complete(r);
      end
      RSP_ERROR: begin
        r.op_h.error = 1;
        chk.note($sformatf("%s txn %0d line %h: ERROR", name(), r.txn, r.line));
        // an eviction answered with ERROR keeps nothing it cannot write back
        if (state(r.line) == CS_EVICT_E || state(r.line) == CS_EVICT_M) begin
          set_st(r.line, CS_I);
        end
        finish_other(r, "ERROR");
      end
      default: chk.error($sformatf("%s: %s is not sent to agents", name(), m.op.name()));
    endcase
  endfunction

  function bit grant_fits(rsp_msg_t m, hn_req r);
    return m.amo ? (r.op == REQ_ATOMIC) : (r.op != REQ_ATOMIC && r.qos == m.qos);
  endfunction

  function void resend(int i);
    hn_req r;
    r = retried[i];
    retried.delete(i);
    r.waiting_grant = 0;
    r.resent = 1;
    r.t_grant = now;
    send_req(r, 1'b1);
    // the head may be on the channel already, so the resend goes second
    if (resend_first && req_q.size() > 2) begin
      req_msg_t m;
      m = req_q.pop_back();
      req_q.insert(1, m);
    end
  endfunction

  // A grant may overtake its RETRY, so one that fits no retried request is
  // kept for the next RETRY of its kind
  function void on_grant(rsp_msg_t m);
    n_grant++;
    if (m.amo) n_grant_amo++;
    foreach (retried[i]) begin
      if (grant_fits(m, retried[i])) begin
        resend(i);
        return;
      end
    end
    chk.note($sformatf("%s keeps CRD_GRANT class %0d amo %0d until its RETRY", name(), m.qos, m.amo
             ));
    kept_grants.push_back(m);
    kept_grants_t.push_back(now);
    n_grant_kept++;
  endfunction

  function void use_kept_grant();
    hn_req r;
    r = retried[$];
    foreach (kept_grants[g]) begin
      if (grant_fits(kept_grants[g], r)) begin
        kept_grants.delete(g);
        kept_grants_t.delete(g);
        resend(retried.size() - 1);
        return;
      end
    end
  endfunction

  // A kept grant that no RETRY ever claimed was sent for nothing
  function void check_grants_used();
    foreach (kept_grants[g]) begin
      chk.error($sformatf(
                "%s: CRD_GRANT class %0d amo %0d with no retried request of that kind",
                name(),
                kept_grants[g].qos,
                kept_grants[g].amo
                ));
    end
  endfunction

  function void on_a2a_rsp(rsp_msg_t m);
    hn_req r;
    if (m.op != RSP_INV_ACK || int'(m.dst) != id) begin
      chk.error($sformatf("%s: %s from agent %0d", name(), m.op.name(), m.src));
      return;
    end
    r = find_txn(int'(m.txn), "INV_ACK");
    if (r == null) return;
    if (r.op != REQ_GETX && r.op != REQ_UPGRADE) begin
      chk.error($sformatf("%s txn %0d: INV_ACK for %s", name(), r.txn, r.op.name()));
      return;
    end
    r.acks_got++;
    try_complete(r);
  endfunction

  function void on_fwd(fwd_msg_t f);
    line_addr_t line;
    cstate_e cs;
    bit owner;
    line = f.addr;
    cs = state(line);
    owner = (cs == CS_E || cs == CS_M || cs == CS_EVICT_E || cs == CS_EVICT_M);
    chk.note($sformatf("%s takes %s line %h in %s", name(), f.op.name(), line, cs_name(cs)));
    if (from_stash.exists(line)) n_stash_met++;
    case (f.op)
      FWD_GETS, FWD_GET_INSTR: begin
        if (!owner) begin
          chk.error($sformatf(
                    "%s: %s for line %h held in %s", name(), f.op.name(), line, cs_name(cs)));
          return;
        end
        if (f.to_home) send_wb_line(int'(f.txn), f.trk, dat[line]);
        else send_owner_data(int'(f.requester), int'(f.txn), f.trk, dat[line], 1'b0);
        if (clean_between_beats && !f.to_home && (cs == CS_M || cs == CS_EVICT_M)) begin
          clean_between_beats = 0;
          order_reply_in_data(cs == CS_M ? RSP_ACCEPTS : RSP_EJECT, int'(f.txn), f.trk, dat[line],
                              1);
          set_st(line, cs == CS_M ? CS_S : CS_I);
          return;
        end
        if (clean_with_first_beat && !f.to_home && (cs == CS_M || cs == CS_EVICT_M)) begin
          clean_with_first_beat = 0;
          order_reply_with_first_beat(cs == CS_M ? RSP_ACCEPTS : RSP_EJECT, int'(f.txn), f.trk,
                                      dat[line]);
          set_st(line, cs == CS_M ? CS_S : CS_I);
          return;
        end
        if (timed_clean_reply && !f.to_home && (cs == CS_M || cs == CS_EVICT_M)) begin
          timed_reply_in_data(cs == CS_M ? RSP_ACCEPTS : RSP_EJECT, int'(f.txn), f.trk, dat[line]);
          set_st(line, cs == CS_M ? CS_S : CS_I);
          return;
        end
        case (cs)
          CS_M: begin
            send_rsp(RSP_PUTS, int'(f.txn), f.trk);
            if (!f.to_home) send_wb_line(int'(f.txn), f.trk, dat[line]);
            set_st(line, CS_S);
          end
          CS_E: begin
            send_rsp(RSP_ACCEPTS, int'(f.txn), f.trk);
            set_st(line, CS_S);
          end
          CS_EVICT_M: begin
            send_rsp(RSP_PUTX, int'(f.txn), f.trk);
            if (!f.to_home) send_wb_line(int'(f.txn), f.trk, dat[line]);
            set_st(line, CS_I);
          end
          default: begin
            send_rsp(RSP_EJECT, int'(f.txn), f.trk);
            set_st(line, CS_I);
          end
        endcase
      end
      FWD_GETX: begin
        if (!owner || f.to_home) begin
          chk.error($sformatf(
                    "%s: FWD_GETX (to_home %0d) for line %h held in %s",
                    name(),
                    f.to_home,
                    line,
                    cs_name(
                        cs
                    )
                    ));
          return;
        end
        send_owner_data(int'(f.requester), int'(f.txn), f.trk, dat[line],
                        cs == CS_M || cs == CS_EVICT_M);
        set_st(line, CS_I);
      end
      FWD_INV: begin
        // A group's INV in a coarse build can reach an agent whose EJECT the
        // home has already finished while its WB_ACK is still on the way
        if (owner && !(cfg.coarse() && cs == CS_EVICT_E)) begin
          chk.error($sformatf("%s: INV for line %h held in %s", name(), line, cs_name(cs)));
        end
        if (cs == CS_S) set_st(line, CS_I);
        if (busy.exists(line) && busy[line].op == REQ_UPGRADE) busy[line].lost = 1;
        send_inv_ack(f);
      end
      FWD_RECALL: begin
        if (!f.to_home) chk.error($sformatf("%s: RECALL without to_home", name()));
        if (recall_ack_after >= 0 && (cs == CS_M || cs == CS_EVICT_M)) begin
          order_reply_in_data(RSP_RECALL_ACK, int'(f.txn), f.trk, dat[line], recall_ack_after);
          recall_ack_after = -1;
        end else if (clean_with_first_beat && (cs == CS_M || cs == CS_EVICT_M)) begin
          order_reply_with_first_beat(RSP_RECALL_ACK, int'(f.txn), f.trk, dat[line]);
          clean_with_first_beat = 0;
        end else if (timed_clean_reply && (cs == CS_M || cs == CS_EVICT_M)) begin
          timed_reply_in_data(RSP_RECALL_ACK, int'(f.txn), f.trk, dat[line]);
        end else if (cs == CS_M || cs == CS_EVICT_M) begin
          send_rsp(RSP_RECALL_DATA, int'(f.txn), f.trk);
          send_wb_line(int'(f.txn), f.trk, dat[line]);
        end else begin
          send_rsp(RSP_RECALL_ACK, int'(f.txn), f.trk);
        end
        if (cs != CS_I) set_st(line, CS_I);
        if (busy.exists(line) && busy[line].op == REQ_UPGRADE) busy[line].lost = 1;
      end
      default: chk.error($sformatf("%s: unknown forward %0d", name(), f.op));
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Stashes
  // ---------------------------------------------------------------------
  function void on_stash(dat_msg_t m, line_addr_t line, bit known);
    hn_stash_in x;
    int key;
    if (int'(m.dst) != id) chk.error($sformatf("%s got DATA_STASH addressed to %0d", name(), m.dst));
    if (m.src != '0 || m.txn != '0 || m.acks != '0 || m.dirty || m.poison) begin
      chk.error($sformatf(
                "%s: DATA_STASH beat %0d with src %0d txn %0d acks %0d dirty %0d poison %0d",
                name(),
                m.beat,
                m.src,
                m.txn,
                m.acks,
                m.dirty,
                m.poison
                ));
    end
    key = int'(m.trk);
    if (!stash_open.exists(key)) begin
      x = new();
      x.line = line;
      x.trk = key;
      x.t_first = now;
      x.why = known ? "" : "no line";
      stash_open[key] = x;
    end
    x = stash_open[key];
    if (x.line != line) begin
      chk.error($sformatf(
                "%s: beats of the DATA_STASH on tracker %0d taken for lines %h and %h",
                name(),
                key,
                x.line,
                line
                ));
    end
    if (x.beats[m.beat]) begin
      chk.error($sformatf("%s: DATA_STASH beat %0d twice on tracker %0d", name(), m.beat, key));
      return;
    end
    x.beats[m.beat] = 1'b1;
    x.data[int'(m.beat)*BEAT_W+:BEAT_W] = m.data;
    if (x.beats == 2'b11) begin
      stash_open.delete(key);
      answer_stash(x);
    end
  endfunction

  // Both beats are in: drop while the line has a request or an eviction
  // out (rule 8), otherwise keep or drop as the test asks
  function void answer_stash(hn_stash_in x);
    cstate_e cs;
    bit busy_line;
    rsp_msg_t m;
    cs = state(x.line);
    busy_line = busy.exists(x.line);
    if (x.why == "") begin
      chk.check($sformatf("%s DATA_STASH", name()), x.line, x.data);
      if (cs == CS_S || cs == CS_E || cs == CS_M) begin
        chk.error($sformatf(
                  "%s: DATA_STASH for line %h while it still holds the line in %s",
                  name(),
                  x.line,
                  cs_name(
                      cs
                  )
                  ));
        x.why = "copy held";
      end else if (busy_line) begin
        x.why = "request outstanding";
        x.busy_retried = busy[x.line].waiting_grant;
        n_stash_busy++;
      end else if (stash_force == 0) begin
        x.why = "told to drop";
      end else if (stash_force != 1 && !rng.pct(stash_keep_pct)) begin
        x.why = "chose to drop";
        n_stash_by_chance++;
      end else if (!stash_room(x.line)) begin
        x.why = "no room";
        n_stash_no_room++;
      end else begin
        x.kept = 1;
      end
    end
    if (x.kept) begin
      dat[x.line] = x.data;
      set_st(x.line, CS_E);
      from_stash[x.line] = 1;
      n_stash_kept++;
      if (stash_evict_kept) begin
        hn_op st_op;
        hn_op ev_op;
        st_op = new();
        st_op.id = -1;
        st_op.kind = AOP_STORE;
        st_op.line = x.line;
        st_op.dword = dword_idx_t'(rng.below(8));
        st_op.value = rng.next();
        push(st_op);
        ev_op = new();
        ev_op.id = -1;
        ev_op.kind = AOP_EVICT;
        ev_op.line = x.line;
        push(ev_op);
      end
    end else begin
      n_stash_dropped++;
    end
    x.t_done = now;
    stashes.push_back(x);
    chk.note($sformatf(
             "%s %s the stash of line %h on tracker %0d%s",
             name(),
             x.kept ? "keeps" : "drops",
             x.line,
             x.trk,
             x.kept ? "" : {": ", x.why}
             ));
    m = '0;
    m.op = x.kept ? RSP_STASH_KEPT : RSP_STASH_DROPPED;
    m.src = agent_t'(id);
    m.trk = trk_t'(x.trk);
    stash_rsp.push_back(m);
    stash_rsp_t.push_back(now + 64'(stash_reply_delay));
  endfunction

  // A full cache evicts a line with no request out to take a stash. The
  // eviction is queued like a test's, so the cache holds one line over
  // its cap until it leaves.
  function bit stash_room(line_addr_t keep);
    line_addr_t cand[$];
    hn_op ev;
    if (cfg.cache_cap == 0 || st.size() < cfg.cache_cap) return 1;
    foreach (st[l]) begin
      if (!busy.exists(l) && l != keep && (st[l] == CS_S || st[l] == CS_E || st[l] == CS_M))
        cand.push_back(l);
    end
    if (cand.size() == 0) return 0;
    ev = new();
    ev.id = -1;
    ev.kind = AOP_EVICT;
    ev.line = cand[rng.below(cand.size())];
    push(ev);
    n_stash_victims++;
    return 1;
  endfunction

  // The latest answered stash of a line, null if none
  function hn_stash_in stash_of(line_addr_t line);
    for (int i = stashes.size() - 1; i >= 0; i--) if (stashes[i].line == line) return stashes[i];
    return null;
  endfunction

  // ---------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------
  function void step(longint t);
    int n;
    now = t;
    n   = 0;
    while (dat_in.size() > 0 && dat_in_t[0] <= now && n < 4) begin
      void'(dat_in_t.pop_front());
      give_dat++;
      on_dat(dat_in.pop_front(), 1'b1);
      n++;
    end
    n = 0;
    while (stash_in.size() > 0 && stash_in_t[0] <= now && n < 4) begin
      void'(stash_in_t.pop_front());
      give_dat++;
      on_stash(stash_in.pop_front(), stash_in_line.pop_front(), stash_in_known.pop_front());
      n++;
    end
    while (stash_rsp.size() > 0 && stash_rsp_t[0] <= now) begin
      void'(stash_rsp_t.pop_front());
      rsp_q.push_back(stash_rsp.pop_front());
      rsp_q_t.push_back(now + 64'(cfg.out_delay[id]));
    end
    n = 0;
    while (a2a_dat_in.size() > 0 && a2a_dat_in_t[0] <= now && n < 4) begin
      void'(a2a_dat_in_t.pop_front());
      on_dat(a2a_dat_in.pop_front(), 1'b0);
      n++;
    end
    n = 0;
    while (rsp_in.size() > 0 && rsp_in_t[0] <= now && n < 4) begin
      void'(rsp_in_t.pop_front());
      give_rsp++;
      on_rsp(rsp_in.pop_front());
      n++;
    end
    while (held_rsp.size() > 0 && now >= hold_rsp_until) begin
      give_rsp++;
      on_rsp(held_rsp.pop_front());
    end
    n = 0;
    while (a2a_rsp_in.size() > 0 && a2a_rsp_in_t[0] <= now && n < 4) begin
      void'(a2a_rsp_in_t.pop_front());
      on_a2a_rsp(a2a_rsp_in.pop_front());
      n++;
    end
    n = 0;
    while (fwd_in.size() > 0 && fwd_in_t[0] <= now && n < 4) begin
      void'(fwd_in_t.pop_front());
      give_fwd++;
      on_fwd(fwd_in.pop_front());
      n++;
    end
    send_ordered();
    issue_ops();
    if (now % 64 == 0) watchdog();
  endfunction

  function void watchdog();
    // a grant that no RETRY claims is reported once and dropped
    while (kept_grants.size() > 0 && now - kept_grants_t[0] > longint'(cfg.watchdog)) begin
      chk.error($sformatf(
                "%s: CRD_GRANT class %0d amo %0d kept for %0d cycles with no RETRY",
                name(),
                kept_grants[0].qos,
                kept_grants[0].amo,
                cfg.watchdog
                ));
      void'(kept_grants.pop_front());
      void'(kept_grants_t.pop_front());
    end
    foreach (by_txn[t]) begin
      hn_req r;
      r = by_txn[t];
      if (!r.wd_fired && now - r.t_start > longint'(cfg.watchdog)) begin
        r.wd_fired = 1;
        chk.error($sformatf(
                  "%s txn %0d %s line %h outstanding for more than %0d cycles",
                  name(),
                  r.txn,
                  r.op.name(),
                  r.line,
                  cfg.watchdog
                  ));
      end
    end
  endfunction

  // Inbound from the fabric, with the agent's own processing delay
  function longint take_time();
    return now + 64'(rng.range(0, cfg.agent_delay_max));
  endfunction

  function void recv_fwd(fwd_msg_t m);
    longint t;
    if (room_fwd <= 0) chk.error($sformatf("%s: FWD without a credit", name()));
    room_fwd--;
    t = take_time();
    if (m.op == hold_fwd_op && t < hold_fwd_until) t = hold_fwd_until;
    fwd_in.push_back(m);
    fwd_in_t.push_back(t);
  endfunction

  // Forwards held by hold_fwd_op are taken from this cycle on
  function void release_fwd();
    hold_fwd_until = now;
    foreach (fwd_in[i]) if (fwd_in[i].op == hold_fwd_op && fwd_in_t[i] > now) fwd_in_t[i] = now;
  endfunction

  function void recv_rsp(rsp_msg_t m);
    if (room_rsp <= 0) chk.error($sformatf("%s: RSP without a credit", name()));
    room_rsp--;
    if (m.op == hold_rsp_op && now < hold_rsp_until) begin
      held_rsp.push_back(m);
      return;
    end
    rsp_in.push_back(m);
    rsp_in_t.push_back(take_time());
  endfunction

  function void recv_dat(dat_msg_t m);
    if (room_dat <= 0) chk.error($sformatf("%s: DATA without a credit", name()));
    room_dat--;
    dat_in.push_back(m);
    dat_in_t.push_back(take_time());
  endfunction

  // A DATA_STASH beat, with the line of the write the testbench matched it
  // to (known 0 when none matched)
  function void recv_stash(dat_msg_t m, line_addr_t line, bit known);
    if (room_dat <= 0) chk.error($sformatf("%s: DATA without a credit", name()));
    room_dat--;
    stash_in.push_back(m);
    stash_in_t.push_back(take_time() + 64'(stash_take_delay));
    stash_in_line.push_back(line);
    stash_in_known.push_back(known);
  endfunction

  function void recv_a2a_rsp(rsp_msg_t m, longint t);
    a2a_rsp_in.push_back(m);
    a2a_rsp_in_t.push_back(t);
  endfunction

  function void recv_a2a_dat(dat_msg_t m, longint t);
    a2a_dat_in.push_back(m);
    a2a_dat_in_t.push_back(t);
  endfunction
endclass
