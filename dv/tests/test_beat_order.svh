// Owners that send beat 1 of their write-back data ahead of beat 0
class hn_test_beat_order extends hn_test_replies;
  // Cycles from an owner's beat 1 to its beat 0. The tracker could finish
  // its RESOLVE and complete several times over in that time if it took
  // beat 1 as the last beat.
  localparam int BEAT0_LAG = 200;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name == "beat_order";
  endfunction

  // Tracker of agent a's first reply op since start_log
  function trk_t reply_trk(int a, rsp_op_e op, string what);
    foreach (env.rsp_in_log[i]) begin
      if (int'(env.rsp_in_log[i].src) == a && env.rsp_in_log[i].op == op)
        return env.rsp_in_log[i].trk;
    end
    expect_that(0, $sformatf("%s: no %s from agent %0d", what, op.name(), a));
    return '0;
  endfunction

  // Agent a's two WB_DATA beats for trk were taken, beat 1 first and beat
  // 0 at least BEAT0_LAG cycles after it
  function void expect_beat1_first(int a, trk_t trk, string what);
    longint beat_t[BEATS];
    int beats;
    beats = 0;
    foreach (beat_t[b]) beat_t[b] = -1;
    foreach (env.dat_in_log[i]) begin
      if (int'(env.dat_in_log[i].src) == a && env.dat_in_log[i].op == DAT_WB_DATA &&
          env.dat_in_log[i].trk == trk) begin
        beat_t[int'(env.dat_in_log[i].beat)] = env.dat_in_log_t[i];
        beats++;
      end
    end
    env.log_inbound = 0;
    expect_that(beats == BEATS && beat_t[1] >= 0 && beat_t[0] >= beat_t[1] + BEAT0_LAG, $sformatf(
                "%s: agent %0d's beats for tracker %0d: %0d taken, beat 1 at %0d, beat 0 at %0d",
                what,
                a,
                trk,
                beats,
                beat_t[1],
                beat_t[0]
                ));
  endfunction

  // Nothing logged but uncorr uncorrectable entries, and no rule break
  // seen by the model
  task expect_no_errors(int uncorr, string what);
    for (int t = 0; t < ERR_TYPES; t++) begin
      int want;
      want = (t == int'(ERR_UNCORR)) ? uncorr : 0;
      expect_count(t, want, want, what);
    end
    expect_that(hn_model_bad_inputs() == bad_base, $sformatf(
                "%s: the model saw %0d rule breaks", what, hn_model_bad_inputs() - bad_base));
  endtask

  // Loads from every agent on fresh lines from base, at least as many as
  // there are trackers, so that tracker trk is given out again. Each is
  // checked by the checker and the model like any other.
  task reuse_tracker(trk_t trk, longint base, string what);
    hn_op ops  [$];
    bit   seen;
    seen = 0;
    for (int k = 0; k < cfg.trackers + cfg.agents; k++) begin
      ops.push_back(start(AOP_LOAD, k % cfg.agents, ln(base + longint'(k))));
    end
    wait_ops(ops);
    foreach (ops[i]) begin
      expect_that(ops[i].done && !ops[i].error, $sformatf(
                  "%s: load %0d after it completed without error", what, i));
      if (ops[i].trk == int'(trk)) seen = 1;
    end
    expect_that(seen, $sformatf("%s: a later load was given tracker %0d again", what, trk));
    wait_idle();
  endtask

  // The line is uncached and served from memory as I
  task expect_line_free(line_addr_t x, string what);
    hn_op op;
    expect_uncached(x, what);
    expect_that(hn_model_dir_state(longint'(x)) == int'(DIR_I), $sformatf(
                "%s: model entry state %0d, want I", what, hn_model_dir_state(longint'(x))));
    load(ag(2), x, op);
    expect_op(op, "DATA_E", CS_E, $sformatf("%s: GETS after it", what));
  endtask

  // ---------------------------------------------------------------------
  // Rounds. Agent ag(0) holds line x in M, then answers the home with
  // beat 1 first.
  // ---------------------------------------------------------------------
  // RECALL for a full-line I/O write, which drops the recalled data
  task round_io_write(line_addr_t x, longint base);
    hn_op  op;
    trk_t  trk;
    string what;
    what = "RECALL for a full-line I/O write, beat 1 first";
    store(ag(0), x, op);
    mark_all();
    start_log();
    env.ag[ag(0)].beat0_lag = BEAT0_LAG;
    io_write_line(x, 1, what);
    env.ag[ag(0)].beat0_lag = -1;
    wait_idle();
    trk = reply_trk(ag(0), RSP_RECALL_DATA, what);
    expect_beat1_first(ag(0), trk, what);
    expect_in_memory(x, env.chk.get(line_index(x)), what);
    expect_no_errors(0, what);
    reuse_tracker(trk, base, what);
    expect_line_free(x, what);
  endtask

  // Invalidate by address, which discards the dirty data
  task round_invalidate(line_addr_t x, longint base);
    hn_op op;
    trk_t trk;
    line_data_t old;
    string what;
    what = "RECALL for an invalidate by address, beat 1 first";
    store(ag(0), x, op);
    old = env.mem.read_line(line_byte_addr(x));
    mark_all();
    start_log();
    env.ag[ag(0)].beat0_lag = BEAT0_LAG;
    maint(1, x, x, 0, what);
    env.ag[ag(0)].beat0_lag = -1;
    wait_idle();
    trk = reply_trk(ag(0), RSP_RECALL_DATA, what);
    expect_beat1_first(ag(0), trk, what);
    expect_in_memory(x, old, what);
    env.chk.put(line_index(x), old);
    expect_no_errors(0, what);
    reuse_tracker(trk, base, what);
    expect_line_free(x, what);
  endtask

  // PUTX, whose data goes to memory
  task round_putx(line_addr_t x, longint base);
    hn_op op;
    hn_op ev;
    line_data_t g;
    string what;
    what = "PUTX, beat 1 first";
    store(ag(0), x, op);
    g = env.chk.get(line_index(x));
    mark_all();
    start_log();
    env.ag[ag(0)].beat0_lag = BEAT0_LAG;
    evict(ag(0), x, ev);
    env.ag[ag(0)].beat0_lag = -1;
    expect_op(ev, "DBID", CS_I, what);
    wait_idle();
    expect_beat1_first(ag(0), trk_t'(ev.trk), what);
    expect_in_memory(x, g, what);
    expect_no_errors(0, what);
    reuse_tracker(trk_t'(ev.trk), base, what);
    expect_line_free(x, what);
  endtask

  // FWD_GETS answered with PUTS and the write-back beats
  task round_puts(line_addr_t x, longint base);
    hn_op op;
    hn_op reader;
    trk_t trk;
    line_data_t g;
    string what;
    what = "FWD_GETS answered with PUTS, beat 1 first";
    store(ag(0), x, op);
    g = env.chk.get(line_index(x));
    mark_all();
    start_log();
    env.ag[ag(0)].beat0_lag = BEAT0_LAG;
    load(ag(1), x, reader);
    env.ag[ag(0)].beat0_lag = -1;
    expect_op(reader, "OWNER", CS_S, what);
    wait_idle();
    trk = reply_trk(ag(0), RSP_PUTS, what);
    expect_beat1_first(ag(0), trk, what);
    expect_in_memory(x, g, what);
    expect_that(hn_model_dir_state(longint'(x)) == int'(DIR_S), $sformatf(
                "%s: model entry state %0d, want S", what, hn_model_dir_state(longint'(x))));
    expect_no_errors(0, what);
    reuse_tracker(trk, base, what);

    // S{owner, reader}, seen by a GETX from a third agent
    store(ag(2), x, op);
    expect_op(op, "DATA_E", CS_M, $sformatf("%s: GETX after it", what));
    expect_state(ag(0), x, CS_I, $sformatf("%s: GETX after it", what));
    expect_state(ag(1), x, CS_I, $sformatf("%s: GETX after it", what));
  endtask

  // Agent ag(1) holds line x in M when x's directory block comes back from
  // memory with two bits of x's entry flipped. A GETS of ag(2) finds the
  // entry uncorrectable, and the recovery recalls every agent. ag(1)
  // answers RECALL_DATA with beat 1 first, and the recovery writes its
  // line to memory before the GETS looks up again.
  task round_recovery(longint blk, longint base);
    hn_op op;
    hn_rng r;
    line_addr_t x;
    line_data_t g;
    trk_t trk;
    int b0;
    int b1;
    bit ok;
    string what;
    what = "recovery RECALL, beat 1 first";
    r = new(seed * 71 + 5);
    x = bl(blk, 5);
    store(ag(1), x, op);
    g = env.chk.get(line_index(x));
    evict_block(blk, ag(3), ok);
    if (!ok) return;
    mark_all();
    start_log();
    b0 = int'(r.below(ENTRY_CW_W));
    b1 = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
    env.flip_bits(beat_addr(entry_addr(x)), entry_mask(x, b0, b1));
    env.ag[ag(1)].beat0_lag = BEAT0_LAG;
    load(ag(2), x, op);
    env.ag[ag(1)].beat0_lag = -1;
    expect_op(op, "DATA_E", CS_E, $sformatf("%s: GETS served after the recovery", what));
    wait_idle();
    trk = reply_trk(ag(1), RSP_RECALL_DATA, what);
    expect_beat1_first(ag(1), trk, what);
    expect_in_memory(x, g, what);
    expect_state(ag(1), x, CS_I, $sformatf("%s: the recovery recalled the owner", what));
    expect_no_errors(1, what);
    expect_first(ERR_UNCORR, x, 1, what);
    reuse_tracker(trk, base, what);
    load(ag(0), x, op);
    expect_op(op, "OWNER", CS_S, $sformatf("%s: GETS of another agent after it", what));
  endtask

  task test_beat_order();
    cfg.place_carveout(4096);
    bring_up();
    hn_model_set_option(HN_OPT_RECOVERY, 1);
    round_io_write(ln(3600), 4200);
    round_invalidate(ln(3601), 4400);
    round_putx(ln(3602), 4600);
    round_puts(ln(3603), 4800);
    round_recovery(82, 5000);
    finish_test();
  endtask

  task run_named(string name);
    if (name == "beat_order") test_beat_order();
  endtask
endclass
