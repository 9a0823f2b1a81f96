// The testbench fabric: merges the agents' messages onto the home's single
// inbound channels, spreads the home's outbound messages to the agents,
// carries agent-to-agent data and acks, and steps the memory and I/O models

// What the testbench sees of the home each cycle
typedef struct {
  logic rst_n;
  logic req_ready;
  agent_vec_t req_crd;
  logic fwd_valid;
  fwd_msg_t fwd;
  logic rsp_out_valid;
  rsp_msg_t rsp_out;
  logic rsp_in_ready;
  agent_vec_t rsp_in_crd;
  logic dat_out_valid;
  dat_msg_t dat_out;
  logic dat_in_ready;
  agent_vec_t dat_in_crd;
  axi_req_t mem;
  io_rsp_t io;
} hn_sample_t;

// What the testbench drives into the home
typedef struct {
  logic rst_n;
  logic req_valid;
  req_msg_t req;
  logic fwd_ready;
  agent_vec_t fwd_crd;
  logic rsp_out_ready;
  agent_vec_t rsp_out_crd;
  logic rsp_in_valid;
  rsp_msg_t rsp_in;
  logic dat_out_ready;
  agent_vec_t dat_out_crd;
  logic dat_in_valid;
  dat_msg_t dat_in;
  axi_rsp_t mem;
  io_req_t io;
} hn_drive_t;

// A DATA_STASH seen at the ports, with the line it was matched to
class hn_stash_out;
  line_addr_t line;
  int target;
  int trk;
  bit [1:0] beats;
  bit known;  // matched to a stashing write
  longint t_first;
  longint t_last;
  bit replied;
  bit kept;
  longint t_reply;  // the answer's handshake into the home
endclass

class hn_env;
  hn_cfg cfg;
  hn_checker chk;
  hn_rng rng;
  hn_agent ag[$];
  hn_axi_mem mem;
  hn_io_master io;
  longint now;
  bit in_reset;
  int rst_hold;  // reset cycles still to drive
  logic rst_drive;  // reset input of the home for the next cycle
  hn_io_op post_reset_io[$];  // presented in the first cycle after reset
  int op_seq;

  // Agent presenting on each inbound channel, -1 when none
  int req_sel;
  int rsp_sel;
  int dat_sel;
  int dat_idx;  // entry of dat_sel's DATA queue on the channel
  int req_rr;
  int rsp_rr;
  int dat_rr;

  hn_drive_t d;
  hn_sample_t seen;  // what the home showed in the cycle that just ended
  logic prev_rst_n;
  bit enable_written;  // the enable write has started since the last reset
  bit test_over;

  // Measurement window
  bit meas_on;
  longint meas_cycles;
  longint meas_r_beats;
  longint meas_r_data_beats;
  longint meas_req_hs;
  longint meas_retries;
  longint meas_d1_hold;
  longint meas_d1_hold_write;
  longint meas_passes;
  longint meas_putx_live;
  longint meas_putx_alloc;
  longint meas_lw_ready;
  longint meas_lw_push;
  longint meas_lw_blocked;
  longint meas_w_beats;

  // Evictions timed at the ports: a PUTX from its REQ handshake to its DBID,
  // its last WB_DATA beat and the AW of its line's memory write, counted
  // when the AW falls in the window, and an EJECT up to its WB_ACK
  longint putx_req_t[line_addr_t];
  longint putx_dbid_t[line_addr_t];
  line_addr_t putx_line_of_trk[int];
  int putx_beats[line_addr_t];
  longint putx_data_t[axi_addr_t];
  line_addr_t putx_line_of_addr[axi_addr_t];
  longint eject_req_t[line_addr_t];
  longint meas_putx;
  longint meas_putx_req_dbid;
  longint meas_putx_dbid_data;
  longint meas_putx_data_aw;
  longint meas_putx_req_aw;
  longint meas_eject;
  longint meas_eject_life;

  // Latency probes: REQ handshake for lat_line, then the first ARVALID and
  // FWD valid for that line
  line_addr_t lat_line = '0;
  bit lat_armed;
  longint lat_req_t;
  longint lat_ar_t;
  longint lat_fwd_t;

  // Stashing: every DATA_STASH, the one whose first beat is out on each
  // tracker, and those whose answer the home has not taken yet by line
  hn_stash_out stashes[$];
  hn_stash_out stash_beats[int];
  hn_stash_out stash_unanswered[line_addr_t];
  localparam int STASH_RECORD_KEEP = 100000;
  // RSP in and DATA in handshakes, kept for tests that check their cycles
  bit log_inbound;
  rsp_msg_t rsp_in_log[$];
  longint rsp_in_log_t[$];
  dat_msg_t dat_in_log[$];
  longint dat_in_log_t[$];
  // Tracker holds seen at the ports: from the REQ handshake that takes a
  // tracker, or from the CRD_GRANT that reserves one for a resend, to the
  // request's COMP_ACK handshake
  bit time_holds;
  longint hold_from[int];
  longint max_hold;
  // FWD handshakes, kept for tests that check their targets
  bit log_fwd;
  fwd_msg_t fwd_log[$];
  longint fwd_log_t[$];

  // Counters
  longint n_req_hs;
  longint n_fwd;
  longint n_rsp_out;
  longint n_dat_out;

  // DATA in storms. While dat_hold is set no agent presents DATA. With
  // dat_beat0_first a WB_DATA beat 0 that is ready anywhere in an agent's
  // queue goes ahead of every other beat. With dat_batch above 0, DATA in
  // waits until that many beats are ready or the oldest of them has waited
  // dat_batch_wait cycles, then sends every ready beat, beat 0s first,
  // before it waits again.
  bit dat_hold;
  bit dat_beat0_first;
  int dat_batch = 0;
  int dat_batch_wait = 200;
  bit dat_draining;

  // Line beats into each data-buffer bank (beat index) per cycle, from R,
  // from DATA in (WB_DATA) and from I/O W, and the backlog they would leave
  // if each bank took one write a cycle
  longint bank_r_beats[BEATS];
  longint bank_dat_beats[BEATS];
  longint bank_io_beats[BEATS];
  int bank_peak_in;  // most R and DATA in beats into one bank in a cycle
  longint bank_double_cycles;  // cycles with an R and a DATA in beat for one bank
  int bank_double_run;  // longest run of such cycles for one bank
  int bank_double_run_now[BEATS];
  // The same run counted on valid alone, which the home's holds cannot cut
  int bank_offer_run;
  int bank_offer_run_now[BEATS];
  int bank_backlog[BEATS];  // R and DATA in beats above one a cycle
  int bank_peak_backlog;
  int bank_backlog_io[BEATS];  // the same with I/O beats added
  int bank_peak_backlog_io;

  // Outbound credits kept at the agents while out_crd_hold is set, and
  // given to the home once it is cleared
  bit out_crd_hold;

  // Sink watch: runs of cycles in which a DATA in beat or an R beat is
  // offered with its ready low, and the data-buffer cycles in which a
  // merge waits for the read port and in which an I/O or atomic read
  // takes it, per bank
  bit sink_watch;
  int sink_dat_run;
  int sink_dat_max;
  longint sink_dat_cycles;
  int sink_r_run;
  int sink_r_max;
  longint sink_r_cycles;
  longint sink_merge_wait[BEATS];
  longint sink_slot_reads[BEATS];
  bit sink_dbuf_pending;  // a write waited in the data buffer in the last cycle

  function new(hn_cfg c, longint unsigned seed);
    cfg = c;
    chk = new(c);
    rng = new(seed);
    for (int i = 0; i < cfg.agents; i++) begin
      hn_agent a;
      a = new(i, cfg, chk, seed);
      ag.push_back(a);
    end
    mem = new(chk, seed);
    io = new(cfg, chk, seed);
    rst_drive = 1'b0;
    rst_hold = 0;
    prev_rst_n = 1'b1;
    reset();
  endfunction

  function void reset();
    foreach (ag[i]) ag[i].reset();
    io.reset();
    mem.reset();
    stash_beats.delete();
    stash_unanswered.delete();
    req_sel = -1;
    rsp_sel = -1;
    dat_sel = -1;
    dat_idx = 0;
    dat_draining = 0;
    foreach (bank_backlog[b]) begin
      bank_backlog[b] = 0;
      bank_backlog_io[b] = 0;
      bank_double_run_now[b] = 0;
      bank_offer_run_now[b] = 0;
    end
    d = idle_drive();
    putx_req_t.delete();
    putx_dbid_t.delete();
    putx_line_of_trk.delete();
    putx_beats.delete();
    putx_data_t.delete();
    putx_line_of_addr.delete();
    eject_req_t.delete();
  endfunction

  function hn_drive_t idle_drive();
    hn_drive_t x;
    x.rst_n = 1'b0;
    x.req_valid = 1'b0;
    x.req = '0;
    x.fwd_ready = 1'b0;
    x.fwd_crd = '0;
    x.rsp_out_ready = 1'b0;
    x.rsp_out_crd = '0;
    x.rsp_in_valid = 1'b0;
    x.rsp_in = '0;
    x.dat_out_ready = 1'b0;
    x.dat_out_crd = '0;
    x.dat_in_valid = 1'b0;
    x.dat_in = '0;
    x.mem = '{default: '0};
    x.io = '{default: '0};
    return x;
  endfunction

  function bit idle();
    foreach (ag[i]) if (!ag[i].idle()) return 0;
    return io.idle() && mem.idle() && !d.req_valid && !d.rsp_in_valid && !d.dat_in_valid;
  endfunction

  // Operations for tests
  function hn_op new_op(aop_e kind, int agent, line_addr_t line);
    hn_op op;
    op = new();
    op.id = op_seq++;
    op.kind = kind;
    op.agent = agent;
    op.line = line;
    op.value = {8'(agent), 24'(op.id), 32'hC0DE_0000 | 32'(op.id & 16'hFFFF)};
    return op;
  endfunction

  function void push(hn_op op);
    ag[op.agent].push(op);
  endfunction

  // Agent with a ready WB_DATA beat 0 anywhere in its DATA queue, round
  // robin; sets dat_idx to that entry
  function int pick_beat0(int rr);
    for (int k = 0; k < cfg.agents; k++) begin
      int i;
      hn_agent a;
      i = (rr + k) % cfg.agents;
      a = ag[i];
      if (a.crd_dat == 0) continue;
      foreach (a.dat_q[j]) begin
        if (a.dat_q_t[j] <= now && a.dat_q[j].op == DAT_WB_DATA && a.dat_q[j].beat == 1'b0) begin
          dat_idx = j;
          return i;
        end
      end
    end
    return -1;
  endfunction

  // DATA in beats ready at the agents, and the cycle the oldest was queued
  function int dat_ready(output longint oldest);
    int n;
    n = 0;
    oldest = now;
    foreach (ag[i]) begin
      foreach (ag[i].dat_q_t[j]) begin
        if (ag[i].dat_q_t[j] <= now) begin
          n++;
          if (ag[i].dat_q_t[j] < oldest) oldest = ag[i].dat_q_t[j];
        end
      end
    end
    return n;
  endfunction

  // Whether DATA in may carry a beat next cycle
  function bit dat_open();
    int n;
    longint oldest;
    if (dat_hold) return 0;
    if (dat_batch == 0) return 1;
    n = dat_ready(oldest);
    if (n == 0) dat_draining = 0;
    else if (!dat_draining && (n >= dat_batch || now - oldest >= longint'(dat_batch_wait)))
      dat_draining = 1;
    return dat_draining;
  endfunction

  // Agent with a message ready for the home on a channel, round robin
  function int pick(int ch, int rr);
    for (int k = 0; k < cfg.agents; k++) begin
      int i;
      hn_agent a;
      i = (rr + k) % cfg.agents;
      a = ag[i];
      case (ch)
        0: if (a.req_q.size() > 0 && a.crd_req > 0 && !a.hold_req) return i;
        1: if (a.rsp_q.size() > 0 && a.rsp_q_t[0] <= now && a.crd_rsp > 0) return i;
        default: if (a.dat_q.size() > 0 && a.dat_q_t[0] <= now && a.crd_dat > 0) return i;
      endcase
    end
    return -1;
  endfunction

  function void check_targets(agent_vec_t v, string what);
    if (v == 0) chk.error($sformatf("%s with no target", what));
    for (int i = cfg.agents; i < AGENTS_MAX; i++) begin
      if (v[i]) chk.error($sformatf("%s to agent %0d, which does not exist", what, i));
    end
  endfunction

  function void credit_in(agent_vec_t v, int ch);
    for (int i = 0; i < cfg.agents; i++) begin
      if (v[i]) begin
        case (ch)
          0: ag[i].crd_req++;
          1: ag[i].crd_rsp++;
          default: ag[i].crd_dat++;
        endcase
        if (ag[i].crd_req > REQ_CREDITS || ag[i].crd_rsp > RSP_IN_CREDITS ||
            ag[i].crd_dat > DAT_IN_CREDITS) begin
          chk.error($sformatf(
                    "agent %0d holds more inbound credits than the home has (channel %0d)", i, ch));
        end
      end
    end
  endfunction

  // One clock edge: takes what the home showed in the cycle that ended and
  // returns what the testbench drives in the next one
  function hn_drive_t step(hn_sample_t s, longint t);
    step_models(s, t);
    d.rst_n = rst_drive;
    return d;
  endfunction

  function void step_models(hn_sample_t s, longint t);
    now = t;
    chk.now = t;
    foreach (ag[i]) ag[i].now = t;
    io.now  = t;
    mem.now = t;

    port_checks(s);
    seen = s;
    prev_rst_n = s.rst_n;
    if (!s.rst_n) enable_written = 0;

    // reset driven from here, so that the first cycle after it is known
    if (rst_hold > 0) begin
      rst_hold--;
      in_reset = 1;
      reset();
      void'(mem.step(s.mem, t, 1'b1));
      void'(io.step(s.io, t, 1'b1));
      d = idle_drive();
      rst_drive = (rst_hold == 0);
      if (rst_hold == 0) begin
        io_rsp_t none;
        none = '{default: '0};
        while (post_reset_io.size() > 0) io.push(post_reset_io.pop_front());
        d.io = io.step(none, t, 1'b0);
      end
      return;
    end
    if (!s.rst_n) begin
      if (!in_reset) begin
        in_reset = 1;
        reset();
      end
      void'(mem.step(s.mem, t, 1'b1));
      void'(io.step(s.io, t, 1'b1));
      d = idle_drive();
      return;
    end
    if (in_reset) begin
      in_reset = 0;
      foreach (ag[i]) ag[i].grant_initial();
    end

    measure(s);

    // handshakes into the home
    if (d.req_valid && s.req_ready) begin
      if (time_holds) time_hold_start(d.req);
      void'(ag[req_sel].req_q.pop_front());
      ag[req_sel].crd_req--;
      req_sel = -1;
      n_req_hs++;
    end
    if (d.rsp_in_valid && s.rsp_in_ready) begin
      if (d.rsp_in.op == RSP_STASH_KEPT || d.rsp_in.op == RSP_STASH_DROPPED) stash_answer(d.rsp_in);
      if (time_holds && d.rsp_in.op == RSP_COMP_ACK) time_hold_end(d.rsp_in);
      if (log_inbound) begin
        rsp_in_log.push_back(d.rsp_in);
        rsp_in_log_t.push_back(now);
      end
      void'(ag[rsp_sel].rsp_q.pop_front());
      void'(ag[rsp_sel].rsp_q_t.pop_front());
      ag[rsp_sel].crd_rsp--;
      rsp_sel = -1;
    end
    if (d.dat_in_valid && s.dat_in_ready) begin
      if (log_inbound) begin
        dat_in_log.push_back(d.dat_in);
        dat_in_log_t.push_back(now);
      end
      ag[dat_sel].dat_q.delete(dat_idx);
      ag[dat_sel].dat_q_t.delete(dat_idx);
      ag[dat_sel].crd_dat--;
      dat_sel = -1;
      dat_idx = 0;
    end

    // handshakes out of the home
    if (s.fwd_valid && d.fwd_ready) begin
      check_targets(s.fwd.targets, s.fwd.op.name());
      if (cfg.line_of(line_index(s.fwd.addr)) != s.fwd.addr)
        chk.error($sformatf("%s names line %h, whose PA[8:6] is not of this slice", s.fwd.op.name(),
                            s.fwd.addr));
      for (int i = 0; i < cfg.agents; i++) if (s.fwd.targets[i]) ag[i].recv_fwd(s.fwd);
      stash_fwd_check(s.fwd);
      if (log_fwd) begin
        fwd_log.push_back(s.fwd);
        fwd_log_t.push_back(now);
      end
      n_fwd++;
    end
    if (s.rsp_out_valid && d.rsp_out_ready) begin
      if (int'(s.rsp_out.dst) >= cfg.agents)
        chk.error($sformatf("%s to agent %0d", s.rsp_out.op.name(), s.rsp_out.dst));
      else ag[s.rsp_out.dst].recv_rsp(s.rsp_out);
      n_rsp_out++;
    end
    if (s.dat_out_valid && d.dat_out_ready) begin
      if (int'(s.dat_out.dst) >= cfg.agents)
        chk.error($sformatf("%s to agent %0d", s.dat_out.op.name(), s.dat_out.dst));
      else if (s.dat_out.op == DAT_DATA_STASH) stash_beat(s.dat_out, t);
      else ag[s.dat_out.dst].recv_dat(s.dat_out);
      n_dat_out++;
    end

    credit_in(s.req_crd, 0);
    credit_in(s.rsp_in_crd, 1);
    credit_in(s.dat_in_crd, 2);

    // agents
    foreach (ag[i]) ag[i].step(t);

    // agent to agent
    foreach (ag[i]) begin
      while (ag[i].a2a_rsp_q.size() > 0) begin
        rsp_msg_t m;
        m = ag[i].a2a_rsp_q.pop_front();
        if (int'(m.dst) >= cfg.agents) chk.error($sformatf("INV_ACK to agent %0d", m.dst));
        else ag[m.dst].recv_a2a_rsp(m, t + 64'(rng.range(cfg.a2a_delay_min, cfg.a2a_delay_max)));
      end
      while (ag[i].a2a_dat_q.size() > 0) begin
        dat_msg_t m;
        longint   at;
        m = ag[i].a2a_dat_q.pop_front();
        // both beats of a line travel together
        if (m.beat == 1'b0) at = t + 64'(rng.range(cfg.a2a_delay_min, cfg.a2a_delay_max));
        if (int'(m.dst) >= cfg.agents) chk.error($sformatf("owner data to agent %0d", m.dst));
        else ag[m.dst].recv_a2a_dat(m, at);
      end
    end

    // what the agents present next
    if (req_sel < 0) begin
      req_sel = pick(0, req_rr);
      if (req_sel >= 0) req_rr = (req_sel + 1) % cfg.agents;
    end
    if (rsp_sel < 0) begin
      rsp_sel = pick(1, rsp_rr);
      if (rsp_sel >= 0) rsp_rr = (rsp_sel + 1) % cfg.agents;
    end
    if (dat_sel < 0 && dat_open()) begin
      dat_idx = 0;
      if (dat_beat0_first || dat_batch > 0) dat_sel = pick_beat0(dat_rr);
      if (dat_sel < 0) begin
        dat_idx = 0;
        dat_sel = pick(2, dat_rr);
      end
      if (dat_sel >= 0) dat_rr = (dat_sel + 1) % cfg.agents;
    end
    d.req_valid = (req_sel >= 0);
    d.req = (req_sel >= 0) ? ag[req_sel].req_q[0] : '0;
    d.rsp_in_valid = (rsp_sel >= 0);
    d.rsp_in = (rsp_sel >= 0) ? ag[rsp_sel].rsp_q[0] : '0;
    d.dat_in_valid = (dat_sel >= 0);
    d.dat_in = (dat_sel >= 0) ? ag[dat_sel].dat_q[dat_idx] : '0;

    // ready and credits back to the home
    d.fwd_ready = rng.pct(cfg.fwd_ready_pct);
    d.rsp_out_ready = rng.pct(cfg.rsp_out_ready_pct);
    d.dat_out_ready = rng.pct(cfg.dat_out_ready_pct);
    d.fwd_crd = '0;
    d.rsp_out_crd = '0;
    d.dat_out_crd = '0;
    foreach (ag[i]) begin
      if (out_crd_hold) break;
      if (ag[i].give_fwd > 0) begin
        ag[i].give_fwd--;
        ag[i].room_fwd++;
        d.fwd_crd[i] = 1'b1;
      end
      if (ag[i].give_rsp > 0) begin
        ag[i].give_rsp--;
        ag[i].room_rsp++;
        d.rsp_out_crd[i] = 1'b1;
      end
      if (ag[i].give_dat > 0) begin
        ag[i].give_dat--;
        ag[i].room_dat++;
        d.dat_out_crd[i] = 1'b1;
      end
    end

    d.mem = mem.step(s.mem, t, 1'b0);
    d.io  = io.step(s.io, t, 1'b0);
  endfunction

  // ---------------------------------------------------------------------
  // Stashing
  // ---------------------------------------------------------------------

  // The stashing write a DATA_STASH beat is for: the record of its first
  // beat, else the oldest write not yet matched that names the target and
  // the line the beat carries. The record is not known when no write does.
  function hn_stash_out stash_match(dat_msg_t m, longint t);
    hn_stash_out x;
    if (stash_beats.exists(int'(m.trk)) && !stash_beats[int'(m.trk)].beats[m.beat]) begin
      x = stash_beats[int'(m.trk)];
      if (m.addr != x.line) begin
        chk.error($sformatf(
                  "DATA_STASH beat %0d on tracker %0d names line %h, its other beat %h",
                  m.beat,
                  m.trk,
                  m.addr,
                  x.line
                  ));
      end
      return x;
    end
    x = new();
    x.target = int'(m.dst);
    x.trk = int'(m.trk);
    x.line = m.addr;
    x.t_first = t;
    foreach (io.stash_wr[i]) begin
      hn_io_op w;
      w = io.stash_wr[i];
      if (w.stash_matched || int'(w.hint.target) != x.target) continue;
      if (line_addr_t'(w.addr >> 6) != m.addr) continue;
      w.stash_matched = 1;
      x.known = 1;
      break;
    end
    stash_beats[x.trk] = x;
    // writes answered long ago are matched or were refused
    while (io.stash_wr.size() > 0 &&
           (io.stash_wr[0].stash_matched ||
            (io.stash_wr[0].done && t - io.stash_wr[0].t_done > STASH_RECORD_KEEP)))
      void'(io.stash_wr.pop_front());
    return x;
  endfunction

  function void stash_beat(dat_msg_t m, longint t);
    hn_stash_out x;
    x = stash_match(m, t);
    if (!x.known) begin
      chk.error($sformatf(
                "DATA_STASH beat %0d to agent %0d on tracker %0d: no stashing write names that agent and line %h",
                m.beat,
                m.dst,
                m.trk,
                m.addr
                ));
    end
    if (x.beats[m.beat]) chk.error($sformatf("DATA_STASH beat %0d twice on tracker %0d", m.beat, m.trk));
    x.beats[m.beat] = 1'b1;
    x.t_last = t;
    if (x.beats == 2'b01 || x.beats == 2'b10) begin
      if (x.known) stash_unanswered[x.line] = x;
    end else begin
      stash_beats.delete(x.trk);
      stashes.push_back(x);
    end
    ag[m.dst].recv_stash(m, x.line, x.known);
  endfunction

  // A STASH_KEPT or STASH_DROPPED taken by the home
  function void stash_answer(rsp_msg_t m);
    foreach (stashes[i]) begin
      hn_stash_out x;
      x = stashes[i];
      if (!x.replied && x.trk == int'(m.trk) && x.target == int'(m.src)) begin
        x.replied = 1;
        x.kept = (m.op == RSP_STASH_KEPT);
        x.t_reply = now;
        if (stash_unanswered.exists(x.line) && stash_unanswered[x.line] == x)
          stash_unanswered.delete(x.line);
        return;
      end
    end
  endfunction

  // No forward of another operation reaches a target before its answer
  function void stash_fwd_check(fwd_msg_t f);
    hn_stash_out x;
    if (!stash_unanswered.exists(f.addr)) return;
    x = stash_unanswered[f.addr];
    if (f.targets[x.target]) begin
      chk.error($sformatf(
                "%s for line %h reached agent %0d before the home took its stash answer",
                f.op.name(),
                f.addr,
                x.target
                ));
    end
  endfunction

  // DATA_STASH lines to an agent, optionally of one line
  function int stashes_to(int agent, line_addr_t line, bit any_line = 0);
    int n;
    n = 0;
    foreach (stashes[i]) if (stashes[i].target == agent && (any_line || stashes[i].line == line)) n++;
    return n;
  endfunction

  function hn_stash_out last_stash(line_addr_t line);
    for (int i = stashes.size() - 1; i >= 0; i--) if (stashes[i].line == line) return stashes[i];
    return null;
  endfunction

  // Nothing is accepted or granted before enable, and nothing moves in reset
  function void port_checks(hn_sample_t s);
    if (test_over) return;
    if (s.rst_n && !in_reset && !enable_written) begin
      if (s.req_ready || s.rsp_in_ready || s.dat_in_ready || s.io.awready || s.io.arready ||
          s.io.wready) begin
        chk.error("a port is ready before the home is enabled");
      end
      if (s.req_crd != 0 || s.rsp_in_crd != 0 || s.dat_in_crd != 0) begin
        chk.error("the home granted credits before it was enabled");
      end
    end
    if (!s.rst_n && !prev_rst_n) begin
      if (s.req_ready || s.rsp_in_ready || s.dat_in_ready || s.io.awready || s.io.arready ||
          s.io.wready || s.mem.arvalid || s.mem.awvalid || s.mem.wvalid || s.fwd_valid ||
          s.rsp_out_valid || s.dat_out_valid) begin
        chk.error("a port is active in reset");
      end
    end
  endfunction

  function void measure(hn_sample_t s);
    if (lat_armed) begin
      if (d.req_valid && s.req_ready && d.req.addr == lat_line && lat_req_t < 0) lat_req_t = now;
      if (lat_req_t >= 0 && lat_ar_t < 0 && s.mem.arvalid &&
          s.mem.araddr[AXI_ADDR_W-1:6] == line_index(
              lat_line
          )) begin
        lat_ar_t = now;
      end
      if (lat_req_t >= 0 && lat_fwd_t < 0 && s.fwd_valid && s.fwd.addr == lat_line) lat_fwd_t = now;
    end
    if (meas_on) begin
      meas_cycles++;
      if (d.mem.rvalid && s.mem.rready) begin
        meas_r_beats++;
        if (d.mem.rid[AXI_ID_W-1:AXI_ID_W-2] == 2'b00) meas_r_data_beats++;
      end
      if (d.req_valid && s.req_ready) meas_req_hs++;
      if (s.rsp_out_valid && d.rsp_out_ready && s.rsp_out.op == RSP_RETRY) meas_retries++;
    end
    count_bank_beats(s);
    time_evictions(s);
    if (sink_watch) watch_sink(s);
  endfunction

  function void clear_sink_watch();
    sink_dat_run = 0;
    sink_dat_max = 0;
    sink_dat_cycles = 0;
    sink_r_run = 0;
    sink_r_max = 0;
    sink_r_cycles = 0;
    foreach (sink_merge_wait[b]) begin
      sink_merge_wait[b] = 0;
      sink_slot_reads[b] = 0;
    end
  endfunction

  function void watch_sink(hn_sample_t s);
    if (d.dat_in_valid && !s.dat_in_ready) begin
      sink_dat_run++;
      sink_dat_cycles++;
      if (sink_dat_run > sink_dat_max) sink_dat_max = sink_dat_run;
    end else begin
      sink_dat_run = 0;
    end
    if (d.mem.rvalid && !s.mem.rready) begin
      sink_r_run++;
      sink_r_cycles++;
      if (sink_r_run > sink_r_max) sink_r_max = sink_r_run;
    end else begin
      sink_r_run = 0;
    end
  endfunction

  // Data-buffer strobes of the cycle that just ended, seen inside the home
  function void count_sink(logic [BEATS-1:0] merge_wait, logic [BEATS-1:0] slot_read,
                            logic write_pending);
    sink_dbuf_pending = write_pending;
    if (!sink_watch) return;
    for (int b = 0; b < BEATS; b++) begin
      sink_merge_wait[b] += longint'(merge_wait[b]);
      sink_slot_reads[b] += longint'(slot_read[b]);
    end
  endfunction

  // Line beats handed to the home in the cycle that just ended, by bank
  function void count_bank_beats(hn_sample_t s);
    int from_r  [BEATS];
    int from_dat[BEATS];
    int from_io [BEATS];
    bit offer_r [BEATS];
    bit offer_dat[BEATS];
    foreach (from_r[b]) begin
      from_r[b]   = 0;
      from_dat[b] = 0;
      from_io[b]  = 0;
      offer_r[b]  = 0;
      offer_dat[b] = 0;
    end
    if (d.mem.rvalid && d.mem.rid[AXI_ID_W-1:AXI_ID_W-2] == 2'b00 && mem.cur_rd != null)
      offer_r[(int'(mem.cur_rd.addr[5])+mem.cur_rd.sent)%BEATS] = 1;
    if (d.dat_in_valid && d.dat_in.op == DAT_WB_DATA) offer_dat[d.dat_in.beat] = 1;
    if (d.mem.rvalid && s.mem.rready && d.mem.rid[AXI_ID_W-1:AXI_ID_W-2] == 2'b00 &&
        mem.cur_rd != null) begin
      from_r[(int'(mem.cur_rd.addr[5])+mem.cur_rd.sent)%BEATS]++;
    end
    if (d.dat_in_valid && s.dat_in_ready && d.dat_in.op == DAT_WB_DATA) from_dat[d.dat_in.beat]++;
    if (d.io.wvalid && s.io.wready && io.w_q.size() > 0)
      from_io[(int'(io.w_q[0].addr[5])+io.w_q[0].w_sent)%BEATS]++;
    for (int b = 0; b < BEATS; b++) begin
      int n;
      n = from_r[b] + from_dat[b];
      bank_r_beats[b] += from_r[b];
      bank_dat_beats[b] += from_dat[b];
      bank_io_beats[b] += from_io[b];
      if (n > bank_peak_in) bank_peak_in = n;
      if (from_r[b] > 0 && from_dat[b] > 0) begin
        bank_double_cycles++;
        bank_double_run_now[b]++;
        if (bank_double_run_now[b] > bank_double_run) bank_double_run = bank_double_run_now[b];
      end else begin
        bank_double_run_now[b] = 0;
      end
      if (offer_r[b] && offer_dat[b]) begin
        bank_offer_run_now[b]++;
        if (bank_offer_run_now[b] > bank_offer_run) bank_offer_run = bank_offer_run_now[b];
      end else begin
        bank_offer_run_now[b] = 0;
      end
      bank_backlog[b] = bank_backlog[b] + n > 0 ? bank_backlog[b] + n - 1 : 0;
      if (bank_backlog[b] > bank_peak_backlog) bank_peak_backlog = bank_backlog[b];
      n += from_io[b];
      bank_backlog_io[b] = bank_backlog_io[b] + n > 0 ? bank_backlog_io[b] + n - 1 : 0;
      if (bank_backlog_io[b] > bank_peak_backlog_io) bank_peak_backlog_io = bank_backlog_io[b];
    end
  endfunction

  // The request behind an RSP out message, null when none is in flight
  function hn_req req_of(rsp_msg_t m);
    if (int'(m.dst) >= cfg.agents || !ag[m.dst].by_txn.exists(int'(m.txn))) return null;
    return ag[m.dst].by_txn[int'(m.txn)];
  endfunction

  function void time_evictions(hn_sample_t s);
    if (d.req_valid && s.req_ready) begin
      if (d.req.op == REQ_PUTX) putx_req_t[d.req.addr] = now;
      if (d.req.op == REQ_EJECT) eject_req_t[d.req.addr] = now;
    end

    if (s.rsp_out_valid && d.rsp_out_ready) begin
      hn_req r;
      r = req_of(s.rsp_out);
      if (r != null && r.op == REQ_PUTX && s.rsp_out.op == RSP_DBID && putx_req_t.exists(
              r.line
          )) begin
        putx_dbid_t[r.line] = now;
        putx_line_of_trk[int'(s.rsp_out.trk)] = r.line;
        putx_beats[r.line] = 0;
      end
      if (r != null && r.op == REQ_EJECT && s.rsp_out.op == RSP_WB_ACK && eject_req_t.exists(
              r.line
          )) begin
        if (meas_on) begin
          meas_eject++;
          meas_eject_life += now - eject_req_t[r.line];
        end
        eject_req_t.delete(r.line);
      end
    end

    // the second beat completes the write-back data
    if (d.dat_in_valid && s.dat_in_ready && d.dat_in.op == DAT_WB_DATA && putx_line_of_trk.exists(
            int'(d.dat_in.trk)
        )) begin
      line_addr_t line;
      line = putx_line_of_trk[int'(d.dat_in.trk)];
      putx_beats[line]++;
      if (putx_beats[line] == BEATS) begin
        putx_line_of_trk.delete(int'(d.dat_in.trk));
        putx_beats.delete(line);
        putx_data_t[line_byte_addr(line)] = now;
        putx_line_of_addr[line_byte_addr(line)] = line;
      end
    end

    if (s.mem.awvalid && d.mem.awready && putx_data_t.exists(s.mem.awaddr)) begin
      line_addr_t line;
      line = putx_line_of_addr[s.mem.awaddr];
      if (meas_on) begin
        meas_putx++;
        meas_putx_req_dbid += putx_dbid_t[line] - putx_req_t[line];
        meas_putx_dbid_data += putx_data_t[s.mem.awaddr] - putx_dbid_t[line];
        meas_putx_data_aw += now - putx_data_t[s.mem.awaddr];
        meas_putx_req_aw += now - putx_req_t[line];
      end
      putx_req_t.delete(line);
      putx_dbid_t.delete(line);
      putx_data_t.delete(s.mem.awaddr);
      putx_line_of_addr.delete(s.mem.awaddr);
    end
  endfunction

  function int hold_key(int src, int txn);
    return src * (1 << TXN_W) + txn;
  endfunction

  // A retried request's entry is replaced by its resend's
  function void time_hold_start(req_msg_t m);
    int key;
    key = hold_key(int'(m.src), int'(m.txn));
    if (m.granted && ag[m.src].by_txn.exists(int'(m.txn))) begin
      hold_from[key] = ag[m.src].by_txn[int'(m.txn)].t_grant;
    end else begin
      hold_from[key] = now;
    end
  endfunction

  function void time_hold_end(rsp_msg_t m);
    int key;
    key = hold_key(int'(m.src), int'(m.txn));
    if (!hold_from.exists(key)) return;
    if (now - hold_from[key] > max_hold) max_hold = now - hold_from[key];
    hold_from.delete(key);
  endfunction

  function void arm_latency(line_addr_t line);
    lat_line  = line;
    lat_req_t = -1;
    lat_ar_t  = -1;
    lat_fwd_t = -1;
    lat_armed = 1;
  endfunction

  // Cycles in which a directory-cache pass waits in D1, seen inside the home
  function void count_d1_hold(bit hold, bit hold_write);
    if (!meas_on) return;
    if (hold) meas_d1_hold++;
    if (hold_write) meas_d1_hold_write++;
  endfunction

  function void count_rates(bit pass_fire, int unsigned putx_live, int unsigned putx_alloc,
                            int unsigned lw_ready, bit lw_push, bit lw_blocked, bit w_beat);
    if (!meas_on) return;
    meas_passes += longint'(pass_fire);
    meas_putx_live += putx_live;
    meas_putx_alloc += putx_alloc;
    meas_lw_ready += lw_ready;
    meas_lw_push += longint'(lw_push);
    meas_lw_blocked += longint'(lw_blocked);
    meas_w_beats += longint'(w_beat);
  endfunction

  function void start_window();
    meas_cycles = 0;
    meas_r_beats = 0;
    meas_r_data_beats = 0;
    meas_req_hs = 0;
    meas_retries = 0;
    meas_putx = 0;
    meas_putx_req_dbid = 0;
    meas_putx_dbid_data = 0;
    meas_putx_data_aw = 0;
    meas_putx_req_aw = 0;
    meas_eject = 0;
    meas_eject_life = 0;
    meas_d1_hold = 0;
    meas_d1_hold_write = 0;
    meas_passes = 0;
    meas_putx_live = 0;
    meas_putx_alloc = 0;
    meas_lw_ready = 0;
    meas_lw_push = 0;
    meas_lw_blocked = 0;
    meas_w_beats = 0;
    meas_on = 1;
  endfunction

  // Hooks for error tests: poisoned memory data, and bits flipped once
  // in a beat the memory returns
  function void poison_line(line_addr_t line);
    axi_addr_t a;
    a = line_byte_addr(line);
    mem.poison_beat[a] = 1;
    mem.poison_beat[a+32] = 1;
    chk.poisoned[line_index(line)] = 1;
  endfunction

  function void flip_bits(axi_addr_t beat_addr, beat_t mask);
    beat_addr[4:0] = '0;
    mem.flip_once[beat_addr] = mask;
  endfunction

  // Counters summed over the agents
  function int total_retries();
    int n;
    n = 0;
    foreach (ag[i]) n += ag[i].n_retry;
    return n;
  endfunction

  function int total_grants();
    int n;
    n = 0;
    foreach (ag[i]) n += ag[i].n_grant;
    return n;
  endfunction
endclass
