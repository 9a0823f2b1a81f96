// Owner replies out of place in their write-back data
class hn_test_replies extends hn_test_errors;
  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"clean_between_beats", "recall_ack_after_data", "clean_with_first_beat",
                        "beat_before_clean_reply", "beat_with_clean_reply",
                        "beat_after_clean_reply", "recall_ack_before_data", "recall_ack_with_beat",
                        "flush_ack_with_beat"};
  endfunction

  int bad_base;

  task mark_all();
    wait_idle();
    clear_log();
    mark_counts();
    bad_base = hn_model_bad_inputs();
  endtask

  // n PROTOCOL errors, the first with the line's address if check_addr,
  // nothing else logged, and n rule breaks seen by the model
  task expect_protocol(line_addr_t x, int n, bit check_addr, string what);
    expect_count(ERR_PROTOCOL, n, n, what);
    for (int t = 0; t < ERR_TYPES; t++) begin
      if (t != int'(ERR_PROTOCOL)) expect_count(t, 0, 0, what);
    end
    expect_first(ERR_PROTOCOL, x, check_addr, what);
    expect_that(
        hn_model_bad_inputs() - bad_base == n, $sformatf(
        "%s: the model saw %0d rule breaks, want %0d", what, hn_model_bad_inputs() - bad_base, n));
  endtask

  task expect_one_protocol(line_addr_t x, string what);
    expect_protocol(x, 1, 1, what);
  endtask

  function void expect_model_entry(line_addr_t x, int state, agent_vec_t sharers, string what);
    int got_state;
    agent_vec_t got_sharers;
    got_state   = hn_model_dir_state(longint'(x));
    got_sharers = agent_vec_t'(hn_model_dir_sharers(longint'(x)));
    expect_that(got_state == state && (state != int'(DIR_S) || got_sharers == sharers), $sformatf(
                "%s: model entry of line %h is state %0d sharers %h, want state %0d sharers %h",
                what,
                x,
                got_state,
                got_sharers,
                state,
                sharers
                ));
  endfunction

  function agent_vec_t vec(int a);
    return agent_vec_t'(1) << a;
  endfunction

  // ---------------------------------------------------------------------
  // ACCEPTS or EJECT between the two WB_DATA beats of a FWD_GETS answer
  // ---------------------------------------------------------------------
  task clean_round(bit evicting, bit instr, line_addr_t x, string what);
    hn_op op;
    hn_op reader;
    hn_op ev;
    hn_agent own;
    line_data_t g;
    agent_vec_t want;
    own = env.ag[ag(0)];
    store(ag(0), x, op);
    g = env.chk.get(line_index(x));
    mark_all();

    own.clean_between_beats = 1;
    if (evicting) begin
      own.hold_req = 1;
      ev = start(AOP_EVICT, ag(0), x);
      wait_cycles(2);
    end
    reader = start(instr ? AOP_IFETCH : AOP_LOAD, ag(1), x);
    wait_op(reader);
    expect_op(reader, "OWNER", CS_S, $sformatf("%s: read served by the owner", what));
    own.hold_req = 0;
    if (evicting) begin
      wait_op(ev);
      expect_op(ev, "WB_ACK", CS_I, $sformatf("%s: the owner's PUTX after the forward", what));
    end
    wait_idle();
    expect_that(!own.clean_between_beats && own.ordered.size() == 0, $sformatf(
                "%s: the owner sent its reply between its beats", what));
    expect_one_protocol(x, what);
    expect_in_memory(x, g, what);
    want = evicting ? vec(ag(1)) : vec(ag(0)) | vec(ag(1));
    expect_model_entry(x, int'(DIR_S), want, what);

    // S{owner, reader} or S{reader}, seen by a GETX from a third agent
    store(ag(2), x, op);
    expect_op(op, "DATA_E", CS_M, $sformatf("%s: GETX after the reply", what));
    expect_state(ag(0), x, CS_I, $sformatf("%s: GETX after the reply", what));
    expect_state(ag(1), x, CS_I, $sformatf("%s: GETX after the reply", what));
    expect_that(op.acks == (evicting ? 1 : 2), $sformatf(
                "%s: GETX collected %0d acks, want %0d", what, op.acks, evicting ? 1 : 2));
  endtask

  task test_clean_between_beats();
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    for (int i = 0; i < 3; i++) begin
      clean_round(0, i == 2, ln(3200 + 2 * i), "ACCEPTS between the owner's beats");
      clean_round(1, i == 2, ln(3201 + 2 * i), "EJECT between the owner's beats");
    end
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // RECALL_ACK after one or both beats of the recalled owner's dirty data
  // ---------------------------------------------------------------------
  localparam line_strb_t PARTIAL_STRB = 64'h00F0_FF00_0000_0000;

  // An I/O write to line x, answered OKAY: some bytes of the upper beat,
  // or with full the whole line
  task io_write_line(line_addr_t x, bit full, string what);
    hn_io_op io;
    longint  t0;
    io = new();
    io.write = 1;
    io.id = 3;
    io.beats = full ? 2 : 1;
    io.addr = {x, 6'd0};
    io.addr[5] = !full;
    for (int k = 0; k < 8; k++) io.wdata[k*64+:64] = mix64(64'(x) + 64'(k));
    io.wstrb = full ? '1 : PARTIAL_STRB;
    env.io.push(io);
    t0 = env.now;
    while (!io.done && env.now - t0 < longint'(cfg.watchdog)) @(posedge vif.clk);
    expect_that(io.done && io.resp == AXI_RESP_OKAY, $sformatf("%s: write answered OKAY", what));
  endtask

  // An atomic ADD from ag(1) on word w of line x, whose old value must be
  // want
  task atomic_add(line_addr_t x, dword_idx_t w, logic [63:0] want, string whose, string what);
    hn_op amo;
    amo = mk(AOP_ATOMIC, ag(1), x);
    amo.amo = AMO_ADD;
    amo.dword = w;
    amo.value = 64'h0000_0100_0000_0001;
    do_op(amo);
    expect_that(amo.done && !amo.error && !amo.poison, $sformatf("%s: completed", what));
    expect_that(amo.result == want, $sformatf(
                "%s: old value %h, want %s %h", what, amo.result, whose, want));
  endtask

  task recall_round(string kind, int ahead, line_addr_t x);
    hn_op op;
    hn_agent own;
    line_data_t g;
    line_data_t old;
    string what;
    what = $sformatf("%s, RECALL_ACK after %0d beats", kind, ahead);
    own  = env.ag[ag(0)];
    old  = env.chk.get(line_index(x));
    store(ag(0), x, op);
    g = env.chk.get(line_index(x));
    mark_all();
    own.recall_ack_after = ahead;

    case (kind)
      "flush": begin
        maint(0, x, x, 0, what);
        expect_in_memory(x, g, what);
      end
      "invalidate": begin
        maint(1, x, x, 0, what);
        expect_in_memory(x, old, what);
        env.chk.put(line_index(x), old);
      end
      "I/O partial write": begin
        io_write_line(x, 0, what);
        wait_idle();
        expect_in_memory(x, env.chk.get(line_index(x)), what);
      end
      default: begin  // atomic, old value checked by the requester
        atomic_add(x, dword_idx_t'(op.dword), g[int'(op.dword)*64+:64], "the owner's", what);
        wait_idle();
        expect_in_memory(x, env.chk.get(line_index(x)), what);
      end
    endcase
    expect_that(own.recall_ack_after < 0 && own.ordered.size() == 0, $sformatf(
                "%s: the owner sent RECALL_ACK after its beats", what));
    expect_uncached(x, what);
    expect_one_protocol(x, what);
    expect_model_entry(x, int'(DIR_I), '0, what);

    // the line is served from memory as I
    load(ag(2), x, op);
    expect_op(op, "DATA_E", CS_E, $sformatf("%s: GETS after it", what));
  endtask

  task test_recall_ack_after_data();
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    for (int ahead = 1; ahead <= BEATS; ahead++) begin
      recall_round("flush", ahead, ln(3300 + ahead));
      recall_round("I/O partial write", ahead, ln(3310 + ahead));
      recall_round("atomic", ahead, ln(3320 + ahead));
      recall_round("invalidate", ahead, ln(3330 + ahead));
    end
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // A clean reply in the cycle of the owner's first WB_DATA beat
  // ---------------------------------------------------------------------
  localparam int LATE_GAP = 200;

  task start_log();
    env.rsp_in_log.delete();
    env.rsp_in_log_t.delete();
    env.dat_in_log.delete();
    env.dat_in_log_t.delete();
    env.log_inbound = 1;
  endtask

  // The cycles in which agent a's reply op and its WB_DATA beats for the
  // same tracker were taken, from the log started by start_log
  function void inbound_cycles(int a, rsp_op_e op, output longint reply_t,
                               output longint beat_t[BEATS], output int beats);
    trk_t trk;
    reply_t = -1;
    beats   = 0;
    foreach (beat_t[b]) beat_t[b] = -1;
    foreach (env.rsp_in_log[i]) begin
      if (int'(env.rsp_in_log[i].src) == a && env.rsp_in_log[i].op == op && reply_t < 0) begin
        reply_t = env.rsp_in_log_t[i];
        trk = env.rsp_in_log[i].trk;
      end
    end
    foreach (env.dat_in_log[i]) begin
      if (int'(env.dat_in_log[i].src) == a && env.dat_in_log[i].op == DAT_WB_DATA &&
          env.dat_in_log[i].trk == trk) begin
        beat_t[int'(env.dat_in_log[i].beat)] = env.dat_in_log_t[i];
        beats++;
      end
    end
    env.log_inbound = 0;
  endfunction

  function void expect_cycles(rsp_op_e op, bit ok, longint reply_t, longint beat_t[BEATS],
                              int beats, string what);
    expect_that(ok && reply_t >= 0 && beats == BEATS, $sformatf(
                "%s: %s taken at cycle %0d, %0d beats, beat 0 at %0d, beat 1 at %0d",
                what,
                op.name(),
                reply_t,
                beats,
                beat_t[0],
                beat_t[1]
                ));
  endfunction

  // Agent a's reply op and its first WB_DATA beat were taken in one cycle,
  // and its second beat later
  function void expect_with_first_beat(int a, rsp_op_e op, string what);
    longint reply_t;
    longint beat_t[BEATS];
    int beats;
    inbound_cycles(a, op, reply_t, beat_t, beats);
    expect_cycles(op, beat_t[0] == reply_t && beat_t[1] > reply_t, reply_t, beat_t, beats, what);
  endfunction

  // The first beat exactly lag cycles after the reply and the second gap
  // cycles after the first
  function void expect_beat_cycles(int a, rsp_op_e op, int lag, int gap, string what);
    longint reply_t;
    longint beat_t[BEATS];
    int beats;
    inbound_cycles(a, op, reply_t, beat_t, beats);
    expect_cycles(op, beat_t[0] == reply_t + lag && beat_t[1] == beat_t[0] + gap, reply_t, beat_t,
                  beats, what);
  endfunction

  // The reply op of agent a has been taken
  task wait_reply_taken(int a, rsp_op_e op, string what);
    longint t0;
    bit seen;
    t0   = env.now;
    seen = 0;
    while (!seen && env.now - t0 < longint'(cfg.watchdog)) begin
      @(posedge vif.clk);
      foreach (env.rsp_in_log[i]) begin
        if (int'(env.rsp_in_log[i].src) == a && env.rsp_in_log[i].op == op) seen = 1;
      end
    end
    expect_that(seen, $sformatf("%s: %s taken", what, op.name()));
  endtask

  // ACCEPTS (the owner held M) or EJECT (its PUTX was queued) in the cycle
  // of the first beat of its FWD_GETS or FWD_GET_INSTR answer. With late,
  // the second beat comes LATE_GAP cycles after them, and the errors are
  // also compared with the model's before it.
  task first_beat_forward(bit evicting, bit instr, bit late, line_addr_t x, string what);
    hn_op op;
    hn_op reader;
    hn_op ev;
    hn_agent own;
    line_data_t old;
    agent_vec_t want;
    int gap;
    own = env.ag[ag(0)];
    store(ag(0), x, op);
    old = env.mem.read_line(line_byte_addr(x));
    mark_all();
    start_log();

    own.clean_with_first_beat = 1;
    gap = own.order_gap;
    if (late) own.order_gap = LATE_GAP;
    if (evicting) begin
      own.hold_req = 1;
      ev = start(AOP_EVICT, ag(0), x);
      wait_cycles(2);
    end
    reader = start(instr ? AOP_IFETCH : AOP_LOAD, ag(1), x);
    if (late) begin
      int d;
      wait_reply_taken(ag(0), evicting ? RSP_EJECT : RSP_ACCEPTS, what);
      wait_cycles(LATE_GAP / 2);
      count_since(ERR_PROTOCOL, d);
      expect_that(d == hn_model_bad_inputs() - bad_base, $sformatf(
                  "%s: %0d PROTOCOL errors before the second beat, the model saw %0d rule breaks",
                  what,
                  d,
                  hn_model_bad_inputs() - bad_base
                  ));
    end
    wait_op(reader);
    expect_op(reader, "OWNER", CS_S, $sformatf("%s: read served by the owner", what));
    own.hold_req = 0;
    if (evicting) begin
      wait_op(ev);
      expect_op(ev, "WB_ACK", CS_I, $sformatf("%s: the owner's PUTX after the forward", what));
    end
    wait_idle();
    own.order_gap = gap;
    expect_that(!own.clean_with_first_beat && own.ordered.size() == 0, $sformatf(
                "%s: the owner sent its reply with its first beat", what));
    expect_with_first_beat(ag(0), evicting ? RSP_EJECT : RSP_ACCEPTS, what);

    // Taken as clean, so neither beat is waited for. A dropped input has no
    // line address to log.
    expect_protocol(x, BEATS, 0, what);
    expect_in_memory(x, old, what);
    want = evicting ? vec(ag(1)) : vec(ag(0)) | vec(ag(1));
    expect_model_entry(x, int'(DIR_S), want, what);

    // The owner's dirty data is lost, so memory's copy is the line's value
    // for the GETX that ends the round
    env.chk.put(line_index(x), old);
    store(ag(2), x, op);
    expect_op(op, "DATA_E", CS_M, $sformatf("%s: GETX after the reply", what));
    expect_state(ag(0), x, CS_I, $sformatf("%s: GETX after the reply", what));
    expect_state(ag(1), x, CS_I, $sformatf("%s: GETX after the reply", what));
    expect_that(op.acks == (evicting ? 1 : 2), $sformatf(
                "%s: GETX collected %0d acks, want %0d", what, op.acks, evicting ? 1 : 2));
  endtask

  // RECALL_ACK in the cycle of the first beat of a recalled owner in M
  task first_beat_recall(string kind, line_addr_t x);
    hn_op op;
    hn_agent own;
    line_data_t old;
    string what;
    what = $sformatf("%s, RECALL_ACK with the first beat", kind);
    own  = env.ag[ag(0)];
    store(ag(0), x, op);
    old = env.mem.read_line(line_byte_addr(x));
    mark_all();
    start_log();
    own.clean_with_first_beat = 1;

    // taken as clean, so the owner's dirty data is lost and memory's copy
    // is the line's value
    env.chk.put(line_index(x), old);
    if (kind == "flush") begin
      maint(0, x, x, 0, what);
      expect_in_memory(x, old, what);
    end else begin
      atomic_add(x, dword_idx_t'(op.dword), old[int'(op.dword)*64+:64], "memory's", what);
      wait_idle();
      expect_in_memory(x, env.chk.get(line_index(x)), what);
    end
    expect_that(!own.clean_with_first_beat && own.ordered.size() == 0, $sformatf(
                "%s: the owner sent RECALL_ACK with its first beat", what));
    expect_with_first_beat(ag(0), RSP_RECALL_ACK, what);
    expect_uncached(x, what);
    expect_protocol(x, BEATS, 0, what);
    expect_model_entry(x, int'(DIR_I), '0, what);

    // the line is served from memory as I
    load(ag(2), x, op);
    expect_op(op, "DATA_E", CS_E, $sformatf("%s: GETS after it", what));
  endtask

  task test_clean_with_first_beat();
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    first_beat_forward(0, 0, 0, ln(3400), "ACCEPTS with the owner's first beat");
    first_beat_forward(0, 1, 0, ln(3401), "ACCEPTS to FWD_GET_INSTR with the owner's first beat");
    first_beat_forward(1, 0, 0, ln(3402), "EJECT with the owner's first beat");
    first_beat_forward(0, 0, 1, ln(3405), "ACCEPTS with the first beat, the second late");
    first_beat_recall("flush", ln(3403));
    first_beat_recall("atomic", ln(3404));
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // The first WB_DATA beat one cycle before, in the cycle of, or one cycle
  // after a clean reply
  // ---------------------------------------------------------------------
  // Other agents' RSP and DATA are held this long, so that nothing of
  // theirs shares a cycle with the owner's reply or beats
  localparam int QUIET_DELAY = 300;

  function string timing_name(int lag, int gap);
    if (lag < 0 && gap > -lag) return $sformatf("first beat %0d before, second after", -lag);
    if (lag < 0) return $sformatf("first beat %0d before, second with it", -lag);
    if (lag == 0) return "first beat with it";
    return $sformatf("first beat %0d after", lag);
  endfunction

  // Ready the owner's next answer in M and quiet the other agents. A first
  // beat ahead of the reply makes it the data-carrying one, anything later
  // leaves it clean.
  function void time_agent(int owner, int lag, int gap, ref int saved[AGENTS_MAX]);
    env.ag[owner].timed_clean_reply = 1;
    env.ag[owner].timed_beat_lag = lag;
    env.ag[owner].timed_beat_gap = gap;
    foreach (saved[a]) saved[a] = cfg.out_delay[a];
    for (int a = 0; a < cfg.agents; a++) if (a != owner) cfg.out_delay[a] = QUIET_DELAY;
  endfunction

  function void untime_agent(int owner, int saved[AGENTS_MAX], string what);
    foreach (saved[a]) cfg.out_delay[a] = saved[a];
    expect_that(!env.ag[owner].timed_clean_reply, $sformatf(
                "%s: agent %0d sent its timed reply", what, owner));
  endfunction

  function void time_owner(int lag, int gap, ref int saved[AGENTS_MAX]);
    time_agent(ag(0), lag, gap, saved);
  endfunction

  function void untime_owner(int saved[AGENTS_MAX], string what);
    untime_agent(ag(0), saved, what);
  endfunction

  // FWD_GETS answered with ACCEPTS (the owner held M) or EJECT (its PUTX
  // was queued) and both write-back beats
  task timed_forward(bit evicting, int lag, int gap, line_addr_t x);
    hn_op op;
    hn_op reader;
    hn_op ev;
    hn_agent own;
    line_data_t g;
    line_data_t old;
    agent_vec_t want;
    int saved[AGENTS_MAX];
    rsp_op_e reply;
    bit as_data;
    string what;
    reply = evicting ? RSP_EJECT : RSP_ACCEPTS;
    what = $sformatf("%s to FWD_GETS, %s", reply.name(), timing_name(lag, gap));
    as_data = lag < 0;
    own = env.ag[ag(0)];
    store(ag(0), x, op);
    g   = env.chk.get(line_index(x));
    old = env.mem.read_line(line_byte_addr(x));
    mark_all();
    start_log();
    time_owner(lag, gap, saved);
    if (evicting) begin
      own.hold_req = 1;
      ev = start(AOP_EVICT, ag(0), x);
      wait_cycles(2);
    end
    reader = start(AOP_LOAD, ag(1), x);
    wait_op(reader);
    expect_op(reader, "OWNER", CS_S, $sformatf("%s: read served by the owner", what));
    own.hold_req = 0;
    if (evicting) begin
      wait_op(ev);
      expect_op(ev, "WB_ACK", CS_I, $sformatf("%s: the owner's PUTX after the forward", what));
    end
    untime_owner(saved, what);
    wait_idle();
    expect_beat_cycles(ag(0), reply, lag, gap, what);

    // Taken as PUTS or PUTX, the line goes to memory with one error at its
    // address. Taken as clean, both beats are dropped and memory's copy
    // stays the line's value.
    if (as_data) begin
      expect_one_protocol(x, what);
      expect_in_memory(x, g, what);
    end else begin
      expect_protocol(x, BEATS, 0, what);
      expect_in_memory(x, old, what);
      env.chk.put(line_index(x), old);
    end
    want = evicting ? vec(ag(1)) : vec(ag(0)) | vec(ag(1));
    expect_model_entry(x, int'(DIR_S), want, what);

    // S{owner, reader} or S{reader}, seen by a GETX from a third agent
    store(ag(2), x, op);
    expect_op(op, "DATA_E", CS_M, $sformatf("%s: GETX after the reply", what));
    expect_state(ag(0), x, CS_I, $sformatf("%s: GETX after the reply", what));
    expect_state(ag(1), x, CS_I, $sformatf("%s: GETX after the reply", what));
    expect_that(op.acks == (evicting ? 1 : 2), $sformatf(
                "%s: GETX collected %0d acks, want %0d", what, op.acks, evicting ? 1 : 2));
  endtask

  // RECALL_ACK and both beats from an owner in M, recalled by a flush, an
  // I/O write (partial or full-line) or an atomic
  task timed_recall(string kind, int lag, int gap, line_addr_t x);
    hn_op op;
    line_data_t g;
    line_data_t old;
    int saved[AGENTS_MAX];
    bit as_data;
    string what;
    what = $sformatf("RECALL_ACK of the %s, %s", kind, timing_name(lag, gap));
    as_data = lag < 0;
    store(ag(0), x, op);
    g   = env.chk.get(line_index(x));
    old = env.mem.read_line(line_byte_addr(x));
    mark_all();
    start_log();
    time_owner(lag, gap, saved);

    // Taken as clean, the owner's dirty data is lost, so memory's copy is
    // the line's value. Taken as RECALL_DATA, the owner's line is written
    // back by the flush, is what the partial write merges over, is
    // discarded by the full-line write and is the atomic's old value.
    if (!as_data) env.chk.put(line_index(x), old);
    case (kind)
      "flush": maint(0, x, x, 0, what);
      "I/O partial write": io_write_line(x, 0, what);
      "I/O full-line write": io_write_line(x, 1, what);
      default: begin
        line_data_t from;
        string whose;
        from  = as_data ? g : old;
        whose = "memory's";
        if (as_data) whose = "the owner's";
        atomic_add(x, dword_idx_t'(op.dword), from[int'(op.dword)*64+:64], whose, what);
      end
    endcase
    untime_owner(saved, what);
    wait_idle();
    expect_in_memory(x, env.chk.get(line_index(x)), what);
    expect_beat_cycles(ag(0), RSP_RECALL_ACK, lag, gap, what);
    expect_uncached(x, what);
    if (as_data) expect_one_protocol(x, what);
    else expect_protocol(x, BEATS, 0, what);
    expect_model_entry(x, int'(DIR_I), '0, what);

    // the line is served from memory as I
    load(ag(2), x, op);
    expect_op(op, "DATA_E", CS_E, $sformatf("%s: GETS after it", what));
  endtask

  // Every clean reply with its beats at one timing, on lines from base
  task timed_rounds(int lag, int gap, longint base);
    timed_forward(0, lag, gap, ln(base));
    timed_forward(1, lag, gap, ln(base + 1));
    timed_recall("flush", lag, gap, ln(base + 2));
    timed_recall("I/O partial write", lag, gap, ln(base + 3));
    timed_recall("I/O full-line write", lag, gap, ln(base + 4));
    timed_recall("atomic", lag, gap, ln(base + 5));
  endtask

  task test_beat_before_clean_reply();
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    timed_rounds(-1, 1, 3500);
    timed_rounds(-1, 2, 3510);
    finish_test();
  endtask

  task test_beat_with_clean_reply();
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    timed_rounds(0, 1, 3520);
    finish_test();
  endtask

  task test_beat_after_clean_reply();
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    timed_rounds(1, 1, 3530);
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // RECALL_ACK a cycle ahead of both beats of a recalled owner in M
  // ---------------------------------------------------------------------
  // Agent a's reply op was taken before both of its WB_DATA beats
  function void expect_reply_first(int a, rsp_op_e op, string what);
    longint reply_t;
    longint beat_t[BEATS];
    int beats;
    trk_t trk;
    reply_t = -1;
    beats   = 0;
    foreach (env.rsp_in_log[i]) begin
      if (int'(env.rsp_in_log[i].src) == a && env.rsp_in_log[i].op == op && reply_t < 0) begin
        reply_t = env.rsp_in_log_t[i];
        trk = env.rsp_in_log[i].trk;
      end
    end
    foreach (env.dat_in_log[i]) begin
      if (int'(env.dat_in_log[i].src) == a && env.dat_in_log[i].op == DAT_WB_DATA &&
          env.dat_in_log[i].trk == trk) begin
        beat_t[int'(env.dat_in_log[i].beat)] = env.dat_in_log_t[i];
        beats++;
      end
    end
    env.log_inbound = 0;
    expect_that(reply_t >= 0 && beats == BEATS && beat_t[0] == reply_t + 1 &&
                beat_t[1] > beat_t[0], $sformatf(
                "%s: %s taken at cycle %0d, %0d beats, beat 0 at %0d, beat 1 at %0d",
                what,
                op.name(),
                reply_t,
                beats,
                beat_t[0],
                beat_t[1]
                ));
  endfunction

  // Taken as clean, so neither beat is waited for and the owner's dirty
  // data is lost: memory keeps its line for a flush, an atomic acts on it
  // and a partial I/O write merges with it
  task reply_first_recall(string kind, line_addr_t x);
    hn_op op;
    hn_agent own;
    line_data_t old;
    string what;
    int gap;
    what = $sformatf("%s, RECALL_ACK ahead of the beats", kind);
    own  = env.ag[ag(0)];
    store(ag(0), x, op);
    old = env.mem.read_line(line_byte_addr(x));
    mark_all();
    start_log();
    own.recall_ack_after = 0;
    gap = own.order_gap;
    own.order_gap = 0;

    env.chk.put(line_index(x), old);
    case (kind)
      "flush": begin
        maint(0, x, x, 0, what);
        expect_in_memory(x, old, what);
      end
      "I/O partial write": begin
        hn_io_op io;
        longint  t0;
        io = new();
        io.write = 1;
        io.id = 3;
        io.beats = 1;
        io.addr = {x, 6'd0};
        io.addr[5] = 1'b1;
        for (int k = 0; k < 8; k++) io.wdata[k*64+:64] = mix64(64'(x) + 64'(k));
        io.wstrb = PARTIAL_STRB;
        env.io.push(io);
        t0 = env.now;
        while (!io.done && env.now - t0 < longint'(cfg.watchdog)) @(posedge vif.clk);
        expect_that(io.done && io.resp == AXI_RESP_OKAY, $sformatf("%s: write answered OKAY", what
                    ));
        wait_idle();
        expect_in_memory(x, env.chk.get(line_index(x)), what);
      end
      default: begin
        hn_op amo;
        amo = mk(AOP_ATOMIC, ag(1), x);
        amo.amo = AMO_ADD;
        amo.dword = dword_idx_t'(op.dword);
        amo.value = 64'h0000_0100_0000_0001;
        do_op(amo);
        expect_that(amo.done && !amo.error && !amo.poison, $sformatf("%s: completed", what));
        expect_that(amo.result == old[int'(op.dword)*64+:64], $sformatf(
                    "%s: old value %h, want memory's %h", what, amo.result, old[int'(op.dword)*64+:64]
                    ));
        wait_idle();
        expect_in_memory(x, env.chk.get(line_index(x)), what);
      end
    endcase
    wait_idle();
    own.order_gap = gap;
    expect_that(own.recall_ack_after < 0 && own.ordered.size() == 0, $sformatf(
                "%s: the owner sent RECALL_ACK ahead of its beats", what));
    expect_reply_first(ag(0), RSP_RECALL_ACK, what);
    expect_uncached(x, what);
    expect_protocol(x, BEATS, 0, what);
    expect_model_entry(x, int'(DIR_I), '0, what);

    // the line is served from memory as I
    load(ag(2), x, op);
    expect_op(op, "DATA_E", CS_E, $sformatf("%s: GETS after it", what));
  endtask

  task test_recall_ack_before_data();
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    reply_first_recall("flush", ln(3500));
    reply_first_recall("atomic", ln(3501));
    reply_first_recall("I/O partial write", ln(3502));
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // A recovery's RECALL_ACK with the first beat while others still owe
  // their acks
  // ---------------------------------------------------------------------
  // Every other agent's RECALL_ACK for the tracker of agent a's RECALL_ACK
  // was taken after a's last WB_DATA beat, so a's reply was not the last
  // one due
  function void expect_others_after(int a, string what);
    trk_t trk;
    bit found;
    longint last_beat;
    int acks;
    int early;
    longint first_ack;
    longint last_ack;
    found = 0;
    last_beat = -1;
    acks = 0;
    early = 0;
    first_ack = -1;
    last_ack = -1;
    foreach (env.rsp_in_log[i]) begin
      if (int'(env.rsp_in_log[i].src) == a && env.rsp_in_log[i].op == RSP_RECALL_ACK &&
          !found) begin
        trk   = env.rsp_in_log[i].trk;
        found = 1;
      end
    end
    foreach (env.dat_in_log[i]) begin
      if (found && int'(env.dat_in_log[i].src) == a && env.dat_in_log[i].op == DAT_WB_DATA &&
          env.dat_in_log[i].trk == trk && env.dat_in_log_t[i] > last_beat)
        last_beat = env.dat_in_log_t[i];
    end
    foreach (env.rsp_in_log[i]) begin
      if (found && int'(env.rsp_in_log[i].src) != a && env.rsp_in_log[i].op == RSP_RECALL_ACK &&
          env.rsp_in_log[i].trk == trk) begin
        acks++;
        if (env.rsp_in_log_t[i] <= last_beat) early++;
        if (first_ack < 0 || env.rsp_in_log_t[i] < first_ack) first_ack = env.rsp_in_log_t[i];
        if (env.rsp_in_log_t[i] > last_ack) last_ack = env.rsp_in_log_t[i];
      end
    end
    $display("agent %0d's last beat for tracker %0d in cycle %0d, %0d other RECALL_ACKs %s",
             a, trk, last_beat, acks, $sformatf("in cycles %0d to %0d", first_ack, last_ack));
    expect_that(found && acks == cfg.agents - 1 && early == 0, $sformatf(
                "%s: %0d other RECALL_ACKs for the tracker, %0d by cycle %0d, want %0d all later",
                what,
                acks,
                early,
                last_beat,
                cfg.agents - 1
                ));
  endfunction

  // Agent ag(1) holds line x in M when x's directory block comes back from
  // memory with two bits of x's entry flipped. A GETS of ag(2), or a flush,
  // finds the entry uncorrectable and every agent gets a RECALL. ag(1)
  // answers RECALL_ACK with its first beat and sends the second a cycle
  // later, and the others answer QUIET_DELAY cycles later. The reply is
  // clean and the tracker waits for no data from ag(1), so each beat is
  // one PROTOCOL error and ag(1)'s dirty data is lost.
  task recovery_ack_with_beat(bit flush, longint blk);
    hn_op op;
    hn_rng r;
    line_addr_t x;
    line_data_t old;
    int saved[AGENTS_MAX];
    int b0;
    int b1;
    bit ok;
    logic [31:0] lost;
    string what;
    what = "GETS of a line with an uncorrectable entry, RECALL_ACK with the first beat";
    if (flush) what = "flush of a line with an uncorrectable entry, RECALL_ACK with the first beat";
    r = new(seed * 67 + 31 + (flush ? 1 : 0));
    x = bl(blk, 5);
    store(ag(1), x, op);
    evict_block(blk, ag(3), ok);
    if (!ok) return;
    old = env.mem.read_line(line_byte_addr(x));
    mark_all();
    apb_write(REG_ERR_LOST, '0);
    start_log();
    b0 = int'(r.below(ENTRY_CW_W));
    b1 = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
    env.flip_bits(beat_addr(entry_addr(x)), entry_mask(x, b0, b1));
    time_agent(ag(1), 0, 1, saved);

    // ag(1)'s dirty data is dropped, so memory's copy is the line's value
    env.chk.put(line_index(x), old);
    if (flush) begin
      maint(0, x, x, 0, what);
    end else begin
      load(ag(2), x, op);
      expect_op(op, "DATA_E", CS_E, $sformatf("%s: GETS served after the recovery", what));
    end
    untime_agent(ag(1), saved, what);
    wait_idle();
    expect_others_after(ag(1), what);
    expect_beat_cycles(ag(1), RSP_RECALL_ACK, 0, 1, what);
    expect_in_memory(x, old, what);
    expect_state(ag(1), x, CS_I, $sformatf("%s: the recovery recalled the owner", what));

    // The uncorrectable entry is the first record, and the two dropped
    // beats are counted behind it
    expect_count(ERR_PROTOCOL, BEATS, BEATS, what);
    expect_count(ERR_UNCORR, 1, 1, what);
    for (int t = 0; t < ERR_TYPES; t++) begin
      if (t != int'(ERR_PROTOCOL) && t != int'(ERR_UNCORR)) expect_count(t, 0, 0, what);
    end
    expect_first(ERR_UNCORR, x, 1, what);
    apb_read(REG_ERR_LOST, lost);
    expect_that(lost == 32'(BEATS), $sformatf(
                "%s: ERR_LOST %0d, want %0d", what, lost, BEATS));
    expect_that(hn_model_bad_inputs() - bad_base == BEATS &&
                hn_model_bad_input_src() == ag(1), $sformatf(
                "%s: the model saw %0d rule breaks, the last from agent %0d, want %0d from %0d",
                what,
                hn_model_bad_inputs() - bad_base,
                hn_model_bad_input_src(),
                BEATS,
                ag(1)
                ));

    if (flush) begin
      expect_uncached(x, what);
      expect_model_entry(x, int'(DIR_I), '0, what);
      load(ag(2), x, op);
      expect_op(op, "DATA_E", CS_E, $sformatf("%s: GETS after it", what));
    end else begin
      expect_that(hn_model_dir_state(longint'(x)) == int'(DIR_P) &&
                  hn_model_dir_owner(longint'(x)) == ag(2), $sformatf(
                  "%s: model entry state %0d owner %0d, want P(%0d)",
                  what,
                  hn_model_dir_state(longint'(x)),
                  hn_model_dir_owner(longint'(x)),
                  ag(2)
                  ));
      load(ag(0), x, op);
      expect_op(op, "OWNER", CS_S, $sformatf("%s: GETS of another agent after it", what));
    end
  endtask

  task test_recall_ack_with_beat();
    cfg.place_carveout(4096);
    bring_up();
    hn_model_set_option(HN_OPT_RECOVERY, 1);
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    recovery_ack_with_beat(0, 80);
    finish_test();
  endtask

  task test_flush_ack_with_beat();
    cfg.place_carveout(4096);
    bring_up();
    hn_model_set_option(HN_OPT_RECOVERY, 1);
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    recovery_ack_with_beat(1, 81);
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "clean_between_beats": test_clean_between_beats();
      "recall_ack_after_data": test_recall_ack_after_data();
      "clean_with_first_beat": test_clean_with_first_beat();
      "beat_before_clean_reply": test_beat_before_clean_reply();
      "beat_with_clean_reply": test_beat_with_clean_reply();
      "beat_after_clean_reply": test_beat_after_clean_reply();
      "recall_ack_before_data": test_recall_ack_before_data();
      "recall_ack_with_beat": test_recall_ack_with_beat();
      "flush_ack_with_beat": test_flush_ack_with_beat();
      default: ;
    endcase
  endtask
endclass
