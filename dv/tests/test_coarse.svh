// The 64-agent build's coarse sharer vector: one sharer bit for each group
// of four agents, and every rule of the protocol that changes with it
class hn_test_coarse extends hn_test_stash;

  // Maintenance, error-log and directory-block helpers
  hn_test_errors ras;

  // Random traffic: rounds, operations per agent and round
  localparam int COARSE_ROUNDS = 3;
  localparam int COARSE_OPS = 40;
  localparam mix_t MIX_COARSE = '{load: 35, store: 20, ifetch: 20, evict: 15};

  // Lines of the directed cases
  localparam longint UPGRADE_BASE = 2100;
  localparam longint ATOMIC_BASE = 2200;
  localparam longint READERS_BASE = 2300;
  localparam longint ALL_GROUPS_BASE = 2400;
  localparam longint FLUSH_BASE = 2500;
  localparam longint STASH_BASE = 2600;
  localparam longint EJECT_BASE = 2700;
  localparam longint REGAINED_BASE = 2800;

  // Cycles between the requests of the regained-group case
  localparam int REGAINED_GAP = 20;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
    ras = new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"coarse_random", "coarse_upgrade_regrouped", "coarse_atomic_sharer",
                        "coarse_gets_then_readers", "coarse_getx_all_groups",
                        "coarse_flush_all_groups", "coarse_recovery", "coarse_stash_63",
                        "coarse_saturation", "coarse_inv_after_eject",
                        "coarse_upgrade_regained_group"};
  endfunction

  // ---------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------
  task require_coarse();
    if (cfg.agents == COARSE_BUILD_AGENTS) return;
    env.chk.error($sformatf(
                  "%s runs on the %0d-agent build only, this one has %0d agents",
                  test_name,
                  COARSE_BUILD_AGENTS,
                  cfg.agents
                  ));
    end_test(0);
  endtask

  function agent_vec_t agent_bit(int a);
    return agent_vec_t'(1) << a;
  endfunction

  function agent_vec_t every_agent();
    agent_vec_t v;
    v = '0;
    for (int a = 0; a < cfg.agents; a++) v[a] = 1'b1;
    return v;
  endfunction

  // Every agent of every group that one of the given agents is in
  function agent_vec_t groups_of(agent_vec_t agents);
    agent_vec_t v;
    v = '0;
    for (int a = 0; a < cfg.agents; a++) begin
      if (agents[a]) begin
        for (int k = 0; k < hn_cfg::GROUP_AGENTS; k++) begin
          v[cfg.group_of(a)*hn_cfg::GROUP_AGENTS+k] = 1'b1;
        end
      end
    end
    return v;
  endfunction

  function agent_vec_t vec_of(int agents[$]);
    agent_vec_t v;
    v = '0;
    foreach (agents[i]) v[agents[i]] = 1'b1;
    return v;
  endfunction

  // One agent of every group, at a different place in each
  function void one_per_group(ref int agents[$]);
    agents.delete();
    for (int g = 0; g < cfg.agents / hn_cfg::GROUP_AGENTS; g++) begin
      agents.push_back(g * hn_cfg::GROUP_AGENTS + g % hn_cfg::GROUP_AGENTS);
    end
  endfunction

  function bit holds(int agents[$], int a);
    foreach (agents[i]) if (agents[i] == a) return 1;
    return 0;
  endfunction

  function string list_str(int agents[$]);
    string t;
    t = "";
    foreach (agents[i]) t = {t, i == 0 ? "" : " ", $sformatf("%0d", agents[i])};
    return t;
  endfunction

  function void all_of_them(ref int agents[$]);
    agents.delete();
    for (int a = 0; a < cfg.agents; a++) agents.push_back(a);
  endfunction

  // The first agent fetches the line from I (GET_INSTR), the others read it
  // in S, so every one of them holds it in S
  task share(line_addr_t x, int agents[$], string what);
    foreach (agents[i]) begin
      hn_op op;
      if (i % 2 == 0) ifetch(agents[i], x, op);
      else load(agents[i], x, op);
      expect_op(op, "DATA_S", CS_S, $sformatf("%s: agent %0d reads", what, agents[i]));
    end
  endtask

  function void expect_acks(hn_op op, int want, string what);
    expect_that(op.acks == want, $sformatf("%s: %0d acks, want %0d", what, op.acks, want));
  endfunction

  // The model's entry is S and stands for exactly these agents
  function void expect_entry_s(line_addr_t x, agent_vec_t want, string what);
    int ds;
    agent_vec_t got;
    ds  = hn_model_dir_state(longint'(x));
    got = agent_vec_t'(hn_model_dir_holders(longint'(x)));
    expect_that(ds == int'(DIR_S) && got == want, $sformatf(
                "%s: entry in state %0d covers %h, want S covering %h", what, ds, got, want));
  endfunction

  // Forwards and replies seen at the ports from here on
  function void start_log();
    env.fwd_log.delete();
    env.fwd_log_t.delete();
    env.rsp_in_log.delete();
    env.rsp_in_log_t.delete();
    env.log_fwd = 1;
    env.log_inbound = 1;
  endfunction

  // The forwards of one kind for line x since the log started (of tracker
  // only_trk alone, when given) must reach exactly the agents in want, each
  // once, all naming one tracker; returns that tracker
  function int expect_fwd(line_addr_t x, fwd_op_e op, bit to_home, agent_vec_t want, string what,
                          int only_trk = -1);
    agent_vec_t got;
    int trk;
    int parts;
    got = '0;
    trk = -1;
    parts = 0;
    foreach (env.fwd_log[i]) begin
      fwd_msg_t f;
      f = env.fwd_log[i];
      if (f.addr != x || f.op != op) continue;
      if (only_trk >= 0 && int'(f.trk) != only_trk) continue;
      expect_that(f.to_home == to_home, $sformatf(
                  "%s: %s with to_home %0d", what, op.name(), f.to_home));
      expect_that((got & f.targets) == 0, $sformatf(
                  "%s: %s reaches agents %h twice", what, op.name(), got & f.targets));
      expect_that(trk < 0 || trk == int'(f.trk), $sformatf(
                  "%s: the parts of the %s name trackers %0d and %0d", what, op.name(), trk, f.trk
                  ));
      got |= f.targets;
      trk = int'(f.trk);
      parts++;
    end
    expect_that(got == want, $sformatf(
                "%s: %s reached %h in %0d messages, want %h", what, op.name(), got, parts, want));
    return trk;
  endfunction

  // The replies of kind a or b on tracker trk since the log started come
  // from exactly the agents in want, one each
  function void expect_replies(int trk, rsp_op_e a, rsp_op_e b, agent_vec_t want, string what);
    agent_vec_t got;
    int n;
    got = '0;
    n   = 0;
    foreach (env.rsp_in_log[i]) begin
      rsp_msg_t m;
      m = env.rsp_in_log[i];
      if (int'(m.trk) != trk || (m.op != a && m.op != b)) continue;
      got[m.src] = 1'b1;
      n++;
    end
    expect_that(got == want && n == $countones(want), $sformatf(
                "%s: %0d replies (%s or %s) on tracker %0d from %h, want one from each of %h",
                what,
                n,
                a.name(),
                b.name(),
                trk,
                got,
                want
                ));
  endfunction

  function hn_op raw_request(int agent, req_op_e rop, line_addr_t x);
    hn_op op;
    op = mk(AOP_RAW, agent, x);
    op.raw_op = rop;
    return op;
  endfunction

  function void expect_uncached(line_addr_t x, string what);
    foreach (env.ag[a]) expect_state(a, x, CS_I, what);
  endfunction

  // ---------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------

  // Every agent on 24 shared lines and lines of its own, with atomics and
  // I/O on the shared ones and back-pressure everywhere. Each round drains
  // and compares the directory with the agents' copies.
  task test_coarse_random();
    hn_rng r;
    r = new(seed * 61 + 17);
    require_coarse();
    bring_up();
    stress_settings(r);
    cfg.max_outstanding = 4;
    for (int round = 0; round < COARSE_ROUNDS; round++) begin
      hn_op ops[$];
      gen_ops(r, COARSE_OPS, 2000, 24, 3000, 20, 60, MIX_COARSE, ops);
      io_traffic(r, 100, 2000, 24, 20);
      wait_all(ops, 3_000_000);
      wait_idle();
      check_directory();
    end
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // UPGRADE
  // ---------------------------------------------------------------------

  // An UPGRADE from a sharer gets data. Then the regrouped case: a holds S
  // and sends UPGRADE, w's GETX (or UPGRADE, when w shares too) is served
  // first and invalidates a, and rd reads the line through w, so a's group
  // is marked again. a's UPGRADE must still get DATA_E from memory, never
  // UPG_ACK. The last case is the interface specification's example.
  task test_coarse_upgrade_regrouped();
    hn_op op;
    hn_op up;
    line_addr_t x;
    int trk;
    // requester, first writer, reader, and whether the writer shares too
    int cases[5][4] = '{
        '{1, 8, 2, 0},
        '{13, 40, 14, 0},
        '{62, 3, 60, 0},
        '{33, 34, 35, 0},
        '{2, 1, 9, 1}
    };
    require_coarse();
    bring_up();

    x = ln(UPGRADE_BASE);
    share(x, {1, 2}, "UPGRADE from a sharer");
    start_log();
    store(1, x, op);
    expect_op(op, "DATA_E", CS_M, "UPGRADE from a sharer");
    expect_acks(op, 3, "UPGRADE from a sharer");
    void'(expect_fwd(x, FWD_INV, 0, groups_of(agent_bit(1)) & ~agent_bit(1),
                     "UPGRADE from a sharer"));
    wait_idle();

    foreach (cases[i]) begin
      int a;
      int w;
      int rd;
      agent_vec_t want;
      string what;
      a = cases[i][0];
      w = cases[i][1];
      rd = cases[i][2];
      what = $sformatf("UPGRADE of %0d, store of %0d first, then %0d reads", a, w, rd);
      x = ln(UPGRADE_BASE + 1 + i);
      if (cases[i][3] != 0) share(x, {a, w}, what);
      else ifetch(a, x, op);
      env.ag[a].hold_req = 1;
      up = start(AOP_STORE, a, x);
      wait_cycles(3);
      store(w, x, op);
      expect_op(op, "DATA_E", CS_M, {what, ": the first store"});
      expect_acks(op, $countones(groups_of(agent_bit(a)) & ~agent_bit(w)),
                  {what, ": the first store"});
      wait_lost(a, x);
      load(rd, x, op);
      expect_op(op, "OWNER", CS_S, {what, ": the read"});
      settle(200);
      expect_entry_s(x, groups_of(agent_bit(w) | agent_bit(rd)), {what, ": before the UPGRADE"});

      want = groups_of(agent_bit(w) | agent_bit(rd)) & ~agent_bit(a);
      start_log();
      env.ag[a].hold_req = 0;
      wait_op(up);
      expect_op(up, "DATA_E", CS_M, what);
      expect_acks(up, $countones(want), what);
      trk = expect_fwd(x, FWD_INV, 0, want, what);
      wait_idle();
      expect_state(w, x, CS_I, what);
      expect_state(rd, x, CS_I, what);
    end
    check_no_error_logged("coarse UPGRADE");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Atomics
  // ---------------------------------------------------------------------

  // An atomic from an agent that holds S in a group with other sharers
  // invalidates every agent of every marked group, itself included, with
  // the acks to the home. The requester and the other holders read the new
  // value afterwards.
  task atomic_round(int holders[$], int req, longint idx);
    hn_op op;
    hn_op amo;
    line_addr_t x;
    line_data_t g;
    logic [63:0] old;
    agent_vec_t want;
    int trk;
    string what;
    x = ln(idx);
    what = $sformatf("ATOMIC of %0d, holders %s", req, list_str(holders));
    share(x, holders, what);
    g = env.chk.get(line_index(x));
    old = g[63:0];
    want = groups_of(vec_of(holders));
    start_log();
    amo = mk(AOP_ATOMIC, req, x);
    amo.amo = AMO_ADD;
    amo.dword = '0;
    amo.value = 64'd1;
    do_op(amo);
    expect_that(amo.done && !amo.error && amo.how == "ATOMIC_RESULT", $sformatf(
                "%s: answered with %s", what, amo.how));
    expect_that(amo.result == old, $sformatf("%s: old value %h, want %h", what, amo.result, old));
    wait_idle();
    trk = expect_fwd(x, FWD_INV, 1, want, what);
    expect_replies(trk, RSP_INV_ACK, RSP_INV_ACK, want, what);
    expect_uncached(x, what);

    load(req, x, op);
    expect_op(op, "DATA_E", CS_E, {what, ": the requester reads"});
    expect_that(op.result == old + 64'd1, $sformatf(
                "%s: the requester reads %h, want %h", what, op.result, old + 64'd1));
    load(holders[0] == req ? holders[$] : holders[0], x, op);
    expect_that(op.result == old + 64'd1, $sformatf(
                "%s: a former holder reads %h, want %h", what, op.result, old + 64'd1));
    wait_idle();
  endtask

  task test_coarse_atomic_sharer();
    require_coarse();
    bring_up();
    atomic_round({4, 5, 6}, 5, ATOMIC_BASE);
    atomic_round({5, 12, 40}, 5, ATOMIC_BASE + 1);
    atomic_round({4, 5}, 7, ATOMIC_BASE + 2);
    atomic_round({4, 5, 6, 7, 20}, 6, ATOMIC_BASE + 3);
    atomic_round({63, 0, 1}, 0, ATOMIC_BASE + 4);
    check_no_error_logged("coarse atomics");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // GETS in I and later readers
  // ---------------------------------------------------------------------

  // A GETS to a line in I gives DATA_E and P(requester), never a group.
  // The owner may store silently, and the readers and the writer after it
  // must see its data.
  task test_coarse_gets_then_readers();
    hn_op op;
    hn_op ops[$];
    hn_rng r;
    line_addr_t x;
    r = new(seed * 67 + 29);
    require_coarse();
    bring_up();

    // owner stores, a reader of another group, a writer of a third
    x = ln(READERS_BASE);
    load(5, x, op);
    expect_op(op, "DATA_E", CS_E, "GETS in I");
    expect_that(hn_model_dir_state(longint'(x)) == int'(DIR_P) &&
                hn_model_dir_owner(longint'(x)) == 5, "GETS in I leaves P(5)");
    store(5, x, op);
    expect_op(op, "hit", CS_M, "silent store in E");
    load(9, x, op);
    expect_op(op, "OWNER", CS_S, "GETS of agent 9 through the owner");
    settle(200);
    expect_entry_s(x, groups_of(agent_bit(5) | agent_bit(9)), "after the owner's PUTS");
    store(12, x, op);
    expect_op(op, "DATA_E", CS_M, "GETX of agent 12");
    expect_acks(op, $countones(groups_of(agent_bit(5) | agent_bit(9))), "GETX of agent 12");
    load(6, x, op);
    expect_op(op, "OWNER", CS_S, "GETS of agent 6");
    load(13, x, op);
    expect_op(op, "DATA_S", CS_S, "GETS of agent 13");
    wait_idle();
    check_directory();

    // a reader of the owner's own group
    x = ln(READERS_BASE + 1);
    load(20, x, op);
    expect_op(op, "DATA_E", CS_E, "GETS in I");
    ifetch(21, x, op);
    expect_op(op, "OWNER", CS_S, "GET_INSTR of the owner's group");
    store(22, x, op);
    expect_op(op, "DATA_E", CS_M, "GETX of the same group");
    expect_acks(op, 3, "GETX of the same group");
    wait_idle();
    check_directory();

    // the owner evicts, and the next GETS finds I again
    x = ln(READERS_BASE + 2);
    load(40, x, op);
    evict(40, x, op);
    expect_that(op.how == "WB_ACK", $sformatf("EJECT answered with %s", op.how));
    load(41, x, op);
    expect_op(op, "DATA_E", CS_E, "GETS in I after the owner's EJECT");
    store(44, x, op);
    expect_op(op, "OWNER", CS_M, "GETX of agent 44 through the new owner");
    wait_idle();
    check_directory();

    // a dirty owner, a reader through it and a reader from memory
    x = ln(READERS_BASE + 3);
    load(63, x, op);
    store(63, x, op);
    ifetch(0, x, op);
    expect_op(op, "OWNER", CS_S, "GET_INSTR through the dirty owner");
    load(1, x, op);
    expect_op(op, "DATA_S", CS_S, "GETS in S reads the written-back line");
    store(62, x, op);
    expect_op(op, "DATA_E", CS_M, "GETX of agent 62");
    expect_acks(op, 7, "GETX of agent 62");
    wait_idle();
    check_directory();

    // random loads of fresh lines, then readers and writers of every group
    gen_ops(r, 30, READERS_BASE + 16, 64, READERS_BASE + 96, 4, 80,
            '{load: 60, store: 20, ifetch: 10, evict: 10}, ops);
    wait_all(ops, 2_000_000);
    check_no_error_logged("GETS in I and later readers");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Every group marked
  // ---------------------------------------------------------------------

  // A GETX or UPGRADE to a line with all 16 groups marked invalidates the
  // other 63 agents, and DATA_E carries 63 acks
  task all_groups_round(bit everyone, int req, longint idx);
    hn_op op;
    line_addr_t x;
    int holders[$];
    string what;
    int reader;
    x = ln(idx);
    if (everyone) all_of_them(holders);
    else one_per_group(holders);
    what = $sformatf("%s of agent %0d, %0d holders in every group",
                     holds(holders, req) ? "UPGRADE" : "GETX", req, everyone ? 4 : 1);
    share(x, holders, what);
    expect_entry_s(x, every_agent(), what);
    start_log();
    store(req, x, op);
    expect_op(op, "DATA_E", CS_M, what);
    expect_acks(op, cfg.agents - 1, what);
    void'(expect_fwd(x, FWD_INV, 0, every_agent() & ~agent_bit(req), what));
    wait_idle();
    foreach (holders[i]) if (holders[i] != req) expect_state(holders[i], x, CS_I, what);
    reader = (req + 17) % cfg.agents;
    load(reader, x, op);
    expect_op(op, "OWNER", CS_S, {what, ", then a read"});
    wait_idle();
  endtask

  task test_coarse_getx_all_groups();
    require_coarse();
    bring_up();
    all_groups_round(0, 1, ALL_GROUPS_BASE);
    all_groups_round(0, 63, ALL_GROUPS_BASE + 1);
    all_groups_round(1, 37, ALL_GROUPS_BASE + 2);
    all_groups_round(1, 0, ALL_GROUPS_BASE + 3);
    check_no_error_logged("every group marked");
    finish_test();
  endtask

  // A flush, an invalidate and a full I/O write of a line with every group
  // marked wait for 64 INV_ACKs at the home, also from agents that dropped
  // their copy
  task flush_round(int kind, bit everyone, bit dropped, longint idx);
    hn_op op;
    line_addr_t x;
    int holders[$];
    int trk;
    string what;
    x = ln(idx);
    if (everyone) all_of_them(holders);
    else one_per_group(holders);
    what = $sformatf("%s of a line with %0d holders in every group%s",
                     kind == 0 ? "flush" : kind == 1 ? "invalidate" : "full I/O write",
                     everyone ? 4 : 1, dropped ? ", copies dropped" : "");
    share(x, holders, what);
    if (dropped) foreach (holders[i]) evict(holders[i], x, op);
    start_log();
    if (kind == 2) io_do(stash_write(x, 0, 1, 64'(idx) << 12, 1, 0), what);
    else ras.maint(kind == 1, x, x, 0, what);
    wait_idle();
    trk = expect_fwd(x, FWD_INV, 1, every_agent(), what);
    expect_replies(trk, RSP_INV_ACK, RSP_INV_ACK, every_agent(), what);
    expect_uncached(x, what);
    expect_memory(x, what);
    load(holders[1], x, op);
    expect_op(op, "DATA_E", CS_E, {what, ", then a read"});
    wait_idle();
  endtask

  task test_coarse_flush_all_groups();
    require_coarse();
    bring_up();
    flush_round(0, 0, 0, FLUSH_BASE);
    flush_round(0, 1, 0, FLUSH_BASE + 1);
    flush_round(0, 0, 1, FLUSH_BASE + 2);
    flush_round(1, 0, 0, FLUSH_BASE + 3);
    flush_round(2, 0, 0, FLUSH_BASE + 4);
    flush_round(2, 1, 0, FLUSH_BASE + 5);
    check_no_error_logged("every group marked");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Recovery
  // ---------------------------------------------------------------------

  // An entry that comes back from memory uncorrectable is recovered with a
  // RECALL to all 64 agents and 64 replies to the home, the dirty copy is
  // written back, and the request is then served from I
  task recovery_round(longint blk, int entry, int holders[$], bit dirty, int req, bit write,
                      int b0, int b1, int round);
    hn_op op;
    line_addr_t x;
    bit ok;
    int trk;
    longint t0;
    string what;
    x = ras.bl(blk, entry);
    what = $sformatf("recovery of a line %s, then a store or load of agent %0d",
                     dirty ? "in M" : $sformatf("in S with %0d holders", holders.size()), req);
    if (dirty) store(holders[0], x, op);
    else share(x, holders, what);
    ras.evict_block(blk, req, ok);
    if (!ok) return;
    ras.mark_counts();
    env.flip_bits(ras.beat_addr(ras.entry_addr(x)), ras.entry_mask(x, b0, b1));
    start_log();
    t0 = env.now;
    if (write) store(req, x, op);
    else load(req, x, op);
    expect_op(op, "DATA_E", write ? CS_M : CS_E, what);
    expect_acks(op, 0, what);
    $display("METRIC coarse_recovery_request_cycles_%0d=%0d", round, op.t_done - t0);
    expect_memory(x, what);
    trk = expect_fwd(x, FWD_RECALL, 1, every_agent(), what);
    expect_replies(trk, RSP_RECALL_ACK, RSP_RECALL_DATA, every_agent(), what);
    foreach (holders[i]) if (holders[i] != req) expect_state(holders[i], x, CS_I, what);
    ras.expect_count(ERR_UNCORR, 1, 1, what);
  endtask

  task test_coarse_recovery();
    int holders[$];
    hn_rng r;
    int b0;
    int b1;
    r = new(seed * 71 + 31);
    require_coarse();
    cfg.place_carveout(4096);
    bring_up();
    hn_model_set_option(HN_OPT_RECOVERY, 1);
    b0 = int'(r.below(ENTRY_CW_W));
    b1 = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
    recovery_round(80, 5, {37}, 1, 50, 0, b0, b1, 0);
    one_per_group(holders);
    recovery_round(90, 3, holders, 0, 3, 1, b0, b1, 1);
    all_of_them(holders);
    recovery_round(100, 9, holders, 0, 62, 1, b1, b0, 2);
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Stash to the last agent
  // ---------------------------------------------------------------------
  task test_coarse_stash_63();
    hn_op op;
    line_addr_t x;
    longint t0;
    int holders[$];
    int last;
    require_coarse();
    last = cfg.agents - 1;
    bring_up();
    check_registers();
    clear_stash_counts();
    stash_regs(1, '1);

    // a full write to a line in I, kept
    x = ln(STASH_BASE);
    env.ag[last].stash_force = 1;
    t0 = env.now;
    io_do(stash_write(x, last, 1, 64'h2600), "full write to I, stash to the last agent");
    expect_stash(x, last, t0, 1, "full write to I, stash to the last agent");
    exp_kept++;
    load(0, x, op);
    expect_op(op, "OWNER", CS_S, "a GETS after the stash");

    // a partial write to a line with every group marked, kept
    x = ln(STASH_BASE + 1);
    one_per_group(holders);
    share(x, holders, "partial write to S");
    start_log();
    t0 = env.now;
    io_do(stash_write(x, last, 0, 64'h2601), "partial write to S, stash to the last agent");
    expect_stash(x, last, t0, 1, "partial write to S, stash to the last agent");
    exp_kept++;
    void'(expect_fwd(x, FWD_INV, 1, every_agent(), "partial write to S"));
    foreach (holders[i]) if (holders[i] != last) expect_state(holders[i], x, CS_I, "partial write to S");
    expect_memory(x, "partial write to S");

    // a partial write over a dirty owner next to the target, dropped
    x = ln(STASH_BASE + 2);
    store(last - 1, x, op);
    env.ag[last].stash_force = 0;
    t0 = env.now;
    io_do(stash_write(x, last, 0, 64'h2602), "partial write to P dirty, dropped");
    expect_stash(x, last, t0, 0, "partial write to P dirty, dropped");
    exp_dropped++;
    expect_memory(x, "partial write to P dirty, dropped");
    load(1, x, op);
    expect_op(op, "DATA_E", CS_E, "a GETS after the drop");

    // the last agent masked: refused, and its neighbour still stashes
    stash_regs(1, AGENTS_MAX'('1) & ~(AGENTS_MAX'(1) << last));
    refused_write(ln(STASH_BASE + 3), last, 1, "the last agent masked");
    env.ag[last - 1].stash_force = 1;
    t0 = env.now;
    io_do(stash_write(ln(STASH_BASE + 4), last - 1, 1, 64'h2604), "its neighbour unmasked");
    expect_stash(ln(STASH_BASE + 4), last - 1, t0, 1, "its neighbour unmasked");
    exp_kept++;
    env.ag[last].stash_force = -1;
    env.ag[last - 1].stash_force = -1;
    check_stash_counts(exp_kept, exp_dropped, "stashes to the last agents");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Saturation with 64 sources
  // ---------------------------------------------------------------------
  // The 16-agent test's 2,560 misses, spread over 64 sources. Four times as
  // many would keep every request waiting longer than the completion bound
  // on the tracker count alone. The wait for a grant is held to the design's
  // bound for a saturated slice.
  task test_coarse_saturation();
    require_coarse();
    test_saturation(SAT_OPS * FULL_AGENTS / cfg.agents, 1);
  endtask

  // ---------------------------------------------------------------------
  // INV to an owner whose EJECT was served
  // ---------------------------------------------------------------------

  // Agent 4 holds E and sends EJECT, and its WB_ACK is held in the agent.
  // Agent 5's GET_INSTR then marks group 1, so agent 9's GETX sends agent 4
  // an INV while it still waits in E. Agent 9 can only complete with agent
  // 4's INV_ACK, and must do so before the EJECT ends.
  task eject_round(bit from_gets, longint idx);
    hn_op op;
    hn_op ev;
    line_addr_t x;
    longint t0;
    string what;
    x = ln(idx);
    what = $sformatf("INV after agent 4's EJECT, its E from a %s", from_gets ? "GETS" : "GETX");
    if (from_gets) begin
      load(4, x, op);
    end else begin
      op = raw_request(4, REQ_GETX, x);
      do_op(op);
    end
    expect_op(op, "DATA_E", CS_E, {what, ": agent 4 reads"});

    // EJECT served, WB_ACK held
    env.ag[4].hold_rsp_op = RSP_WB_ACK;
    env.ag[4].hold_rsp_until = env.now + HOLD;
    ev = start(AOP_EVICT, 4, x);
    t0 = env.now;
    while (env.ag[4].held_rsp.size() == 0 && env.now - t0 < SETUP_BOUND) @(negedge vif.clk);
    expect_that(env.ag[4].held_rsp.size() == 1, {what, ": the home answered the EJECT"});
    expect_state(4, x, CS_EVICT_E, {what, ": EJECT outstanding"});

    ifetch(5, x, op);
    expect_op(op, "DATA_S", CS_S, {what, ": GET_INSTR of agent 5"});
    expect_entry_s(x, groups_of(agent_bit(5)), {what, ": after the GET_INSTR"});
    expect_state(4, x, CS_EVICT_E, {what, ": EJECT outstanding after the GET_INSTR"});

    // GETX of another group
    start_log();
    store(9, x, op);
    expect_op(op, "DATA_E", CS_M, {what, ": GETX of agent 9"});
    expect_acks(op, 4, {what, ": GETX of agent 9"});
    void'(expect_fwd(x, FWD_INV, 0, groups_of(agent_bit(5)), {what, ": GETX of agent 9"}));
    expect_that(!ev.done, $sformatf("%s: the EJECT ended before agent 9 completed", what));
    expect_state(5, x, CS_I, {what, ": agent 5 after the INV"});

    env.ag[4].hold_rsp_until = env.now;
    wait_op(ev);
    expect_op(ev, "WB_ACK", CS_I, {what, ": the EJECT"});
    wait_idle();
    check_directory();
    load(4, x, op);
    expect_op(op, "OWNER", CS_S, {what, ": agent 4 reads again"});
    wait_idle();
  endtask

  task test_coarse_inv_after_eject();
    require_coarse();
    bring_up();
    eject_round(0, EJECT_BASE);
    eject_round(1, EJECT_BASE + 1);
    check_no_error_logged("INV after a served EJECT");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // UPGRADE after its group was marked again
  // ---------------------------------------------------------------------

  // Agent 5 holds S and its INV is held in the agent. Agent 4's GETX, agent
  // 9's GETS and agent 5's UPGRADE follow 20 cycles apart, and the INV goes
  // on once the UPGRADE has left. Agent 4's answer to the forwarded GETS
  // marks groups 1 and 2, so the UPGRADE finds its group marked although
  // agent 5 holds nothing, and must get DATA_E with 7 acks from memory.
  // The dirty round has agent 4 store first and answer PUTS with its data.
  task regained_round(bit dirty, longint idx);
    hn_op op;
    hn_op wr;
    hn_op rd;
    hn_op up;
    line_addr_t x;
    longint t0;
    agent_vec_t want;
    string what;
    x = ln(idx);
    what = $sformatf("UPGRADE of agent 5 in a regained group, agent 4 %s", dirty ? "dirty" : "clean");
    ifetch(5, x, op);
    expect_op(op, "DATA_S", CS_S, {what, ": GET_INSTR of agent 5"});

    env.ag[5].hold_fwd_op = FWD_INV;
    env.ag[5].hold_fwd_until = env.now + HOLD;
    start_log();
    if (dirty) begin
      wr = start(AOP_STORE, 4, x);
    end else begin
      wr = raw_request(4, REQ_GETX, x);
      env.push(wr);
    end
    wait_cycles(REGAINED_GAP);
    rd = start(AOP_LOAD, 9, x);
    wait_cycles(REGAINED_GAP);
    up = raw_request(5, REQ_UPGRADE, x);
    env.push(up);

    // the UPGRADE out while agent 5 still holds S
    t0 = env.now;
    while ((!env.ag[5].busy.exists(x) || env.ag[5].req_q.size() != 0) &&
           env.now - t0 < SETUP_BOUND)
      @(negedge vif.clk);
    expect_that(env.ag[5].busy.exists(x) && env.ag[5].req_q.size() == 0, $sformatf(
                "%s: the UPGRADE left agent 5", what));
    expect_state(5, x, CS_S, {what, ": agent 5 when its UPGRADE leaves"});
    expect_that(env.ag[5].fwd_in.size() == 1 && !wr.done, $sformatf(
                "%s: agent 5 holds %0d forwards, agent 4 done %0d, want its INV held",
                what,
                env.ag[5].fwd_in.size(),
                wr.done));
    env.ag[5].release_fwd();

    wait_op(wr);
    expect_op(wr, "DATA_E", dirty ? CS_M : CS_E, {what, ": GETX of agent 4"});
    expect_acks(wr, 3, {what, ": GETX of agent 4"});
    void'(expect_fwd(x, FWD_INV, 0, groups_of(agent_bit(5)) & ~agent_bit(4),
                     {what, ": GETX of agent 4"}, wr.trk));
    wait_op(rd);
    expect_op(rd, "OWNER", CS_S, {what, ": GETS of agent 9"});
    expect_replies(rd.trk, dirty ? RSP_PUTS : RSP_ACCEPTS, dirty ? RSP_PUTS : RSP_ACCEPTS,
                   agent_bit(4), {what, ": agent 4's answer"});

    wait_op(up);
    want = groups_of(agent_bit(4) | agent_bit(9)) & ~agent_bit(5);
    expect_op(up, "DATA_E", CS_E, what);
    expect_acks(up, 7, what);
    void'(expect_fwd(x, FWD_INV, 0, want, what, up.trk));
    wait_idle();
    expect_state(4, x, CS_I, what);
    expect_state(9, x, CS_I, what);
    check_directory();
  endtask

  task test_coarse_upgrade_regained_group();
    require_coarse();
    bring_up();
    regained_round(0, REGAINED_BASE);
    regained_round(1, REGAINED_BASE + 1);
    check_no_error_logged("UPGRADE in a regained group");
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "coarse_random": test_coarse_random();
      "coarse_upgrade_regrouped": test_coarse_upgrade_regrouped();
      "coarse_atomic_sharer": test_coarse_atomic_sharer();
      "coarse_gets_then_readers": test_coarse_gets_then_readers();
      "coarse_getx_all_groups": test_coarse_getx_all_groups();
      "coarse_flush_all_groups": test_coarse_flush_all_groups();
      "coarse_recovery": test_coarse_recovery();
      "coarse_stash_63": test_coarse_stash_63();
      "coarse_saturation": test_coarse_saturation();
      "coarse_inv_after_eject": test_coarse_inv_after_eject();
      "coarse_upgrade_regained_group": test_coarse_upgrade_regained_group();
      default: ;
    endcase
  endtask
endclass
