// Grants belong to their source: a request marked granted from an agent
// that holds no grant, sent while another agent's grant is outstanding
class hn_test_grant_source extends hn_test_intake;
  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"granted_other_source", "granted_other_source_atomic",
                        "granted_other_source_slow_memory"};
  endfunction

  localparam int SOURCE_PER_KIND = 12;
  localparam int SOURCE_ATOMICS = 6;
  localparam int SOURCE_TOTAL = 192;
  localparam int SOURCE_ATOMIC_TOTAL = 96;
  localparam int SOURCE_MEM_MIN = 200;
  localparam int SOURCE_MEM_MAX = 400;
  localparam int SOURCE_BASE = 12000;
  localparam int SOURCE_LINES = 1024;
  localparam int GRANT_PATIENCE = 100000;
  localparam int ANSWER_BOUND = 4000;
  // Cycles the grant stays held once the false request has its answer
  localparam int HOLD_AFTER_ANSWER = 32;
  localparam longint HOLD_FOREVER = 64'h7FFF_FFFF_FFFF_FFFF;

  // Slow memory: every read and write answered this late, loads of class 0
  // only, A and B fixed, and B's resends no earlier than SLOW_HOLD cycles
  // after its first grant
  localparam int SLOW_MEM = 1500;
  localparam int SLOW_A = 11;
  localparam int SLOW_B = 4;
  localparam int SLOW_HOLD = 300;

  // Open requests of one kind per agent, most at the most. A large build
  // shares total among its agents, because the atomics wait in turn for
  // eight operand entries and would otherwise outlast the agents' watchdog.
  function int per_agent(int total, int most);
    int n;
    n = total / (cfg.agents - 1);
    if (n < 1) return 1;
    return n > most ? most : n;
  endfunction

  // The home has decided the request: retried, or served far enough that
  // it shows at the agent
  function bit answered(hn_op op);
    hn_agent a;
    a = env.ag[op.agent];
    if (op.done || op.retries > 0 || op.dbids > 0) return 1;
    return a.busy.exists(op.line) && a.busy[op.line].beats != 0;
  endfunction

  // The grant B holds fits what the test saturated
  function bit held_fits(rsp_msg_t m, bit atomic);
    return atomic ? m.amo == 1'b1 : (m.amo == 1'b0 && m.qos == '0);
  endfunction

  // Requests of agents other than a and b that wait for a grant
  function int others_waiting(int a, int b);
    int n;
    n = 0;
    for (int k = 0; k < cfg.agents; k++) begin
      if (k == a || k == b) continue;
      foreach (env.ag[k].busy[l]) if (env.ag[k].busy[l].waiting_grant) n++;
    end
    return n;
  endfunction

  // Agents other than A saturate class 0, or the operand store, and agent B
  // among them keeps its CRD_GRANTs back. Once B holds one of the kind that
  // was retried, A sends a request of that kind marked granted, and B's
  // resends go only after the home has answered A. With slow, memory takes
  // SLOW_MEM cycles and the traffic is class-0 GETS only.
  task test_granted_other_source(bit atomic, bit slow = 0);
    hn_rng r;
    int source_a;
    int source_b;
    int own_n;
    int bad_base;
    int retries0;
    int n_held;
    int per_kind;
    int waiting;
    hn_op false_op;
    rsp_msg_t held;
    hn_op resent_ops[$];
    int resent_retries[$];
    logic [31:0] info;
    longint t0;
    longint t_release;
    longint t_grant;
    string what;
    string request;
    string grant;
    string outcome;
    aop_e kind;

    r = new(seed * 73 + 59 + (atomic ? 1 : 0));
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    env.mem.rd_lat_min = slow ? SLOW_MEM : SOURCE_MEM_MIN;
    env.mem.rd_lat_max = slow ? SLOW_MEM : SOURCE_MEM_MAX;
    env.mem.b_lat_min = slow ? SLOW_MEM : SOURCE_MEM_MIN;
    env.mem.b_lat_max = slow ? SLOW_MEM : SOURCE_MEM_MAX;
    if (slow) begin
      source_a = SLOW_A % cfg.agents;
      source_b = SLOW_B % cfg.agents;
    end else begin
      source_a = cfg.agents - 1;
      source_b = int'(r.below(source_a));
    end
    own_n = own_lines(SOURCE_BASE, SOURCE_LINES);
    kind = atomic ? AOP_ATOMIC : AOP_LOAD;
    if (atomic) begin
      request = "ATOMIC";
      grant = "atomic-only";
    end else begin
      request = "class-0 GETS";
      grant = "class-0";
    end
    what = $sformatf("%s from agent %0d marked granted while agent %0d holds its %s grant",
                     request, source_a, source_b, grant);

    clear_log();
    mark_counts();
    bad_base = hn_model_bad_inputs();
    retries0 = env.total_retries();
    env.ag[source_b].hold_rsp_op = RSP_CRD_GRANT;
    env.ag[source_b].hold_rsp_until = HOLD_FOREVER;

    // saturating traffic, without agent A
    if (atomic) per_kind = per_agent(SOURCE_ATOMIC_TOTAL, SOURCE_ATOMICS);
    else per_kind = per_agent(SOURCE_TOTAL, SOURCE_PER_KIND);
    cfg.max_outstanding = atomic || slow ? per_kind : 2 * per_kind;
    traffic_on = 1;
    fork
      if (atomic)
        agent_traffic(r, 0, source_a - 1, '{AOP_ATOMIC}, 1, per_kind, SOURCE_BASE, own_n, 0, 0,
                      0);
      else if (slow)
        agent_traffic(r, 0, source_a - 1, '{AOP_LOAD}, 1, per_kind, SOURCE_BASE, own_n, 0, 0, 0);
      else
        agent_traffic(r, 0, source_a - 1, '{AOP_LOAD, AOP_STORE}, 1, per_kind, SOURCE_BASE,
                      own_n, 0, 0, 0);
      if (source_a < cfg.agents - 1)
        agent_traffic(r, source_a + 1, cfg.agents - 1, '{AOP_LOAD}, 1, per_kind, SOURCE_BASE,
                      own_n, 0, 0, 0);
    join_none
    $display("agent A is %0d, agent B is %0d, %0d requests of each kind open per agent",
             source_a, source_b, per_kind);

    // B's first grant opens the window
    t0 = env.now;
    while (env.ag[source_b].held_rsp.size() == 0 && env.now - t0 < GRANT_PATIENCE)
      @(negedge vif.clk);
    if (env.ag[source_b].held_rsp.size() == 0) begin
      expect_that(0, $sformatf("agent %0d got no %s CRD_GRANT in %0d cycles of traffic", source_b,
                               grant, GRANT_PATIENCE));
      end_test(0);
    end
    held = env.ag[source_b].held_rsp[0];
    t_grant = env.now;
    $display("agent %0d holds CRD_GRANT class %0d amo %0d from cycle %0d, %0d retries so far",
             source_b, held.qos, held.amo, env.now, env.total_retries() - retries0);
    expect_that(held_fits(held, atomic), $sformatf(
                "agent %0d's first CRD_GRANT is class %0d amo %0d, want a %s grant", source_b,
                held.qos, held.amo, grant));
    expect_that(env.ag[source_a].by_txn.size() == 0 && env.ag[source_a].n_grant == 0, $sformatf(
                "agent %0d has nothing outstanding and was never granted", source_a));

    // A's request with no grant of its own
    false_op = traffic_op(r, kind, source_a, 0, SOURCE_BASE, own_n, 0, 0, 0);
    false_op.mark_granted = 1;
    env.push(false_op);
    t0 = env.now;
    while (!answered(false_op) && env.now - t0 < ANSWER_BOUND) @(negedge vif.clk);
    expect_that(answered(false_op), $sformatf("%s: no answer in %0d cycles", what,
                                              ANSWER_BOUND));
    if (false_op.retries > 0) outcome = "retried";
    else outcome = "served";
    waiting = others_waiting(source_a, source_b);
    $display("%s: %s in cycle %0d, %0d requests of other agents wait for a grant", what, outcome,
             env.now, waiting);

    // Every class-0 tracker is held by a read that long, and a tracker that
    // frees goes to a waiting source's grant before any new request, so
    // A's request can only be retried
    if (slow) begin
      expect_that(waiting > 0, $sformatf(
                  "%s: other agents' requests wait for a grant, so the class is saturated", what));
      expect_that(false_op.retries > 0, $sformatf(
                  "%s: %s, want RETRY as a new request while other sources wait for grants", what,
                  outcome));
    end
    repeat (HOLD_AFTER_ANSWER) @(negedge vif.clk);
    if (slow) while (env.now - t_grant < SLOW_HOLD) @(negedge vif.clk);

    // B resends with every grant it held
    n_held = env.ag[source_b].held_rsp.size();
    t_release = env.now;
    env.ag[source_b].hold_rsp_until = env.now;
    repeat (2) @(negedge vif.clk);
    foreach (env.ag[source_b].by_txn[t]) begin
      hn_req q;
      q = env.ag[source_b].by_txn[t];
      if (q.resent && q.t_grant >= t_release) begin
        resent_ops.push_back(q.op_h);
        resent_retries.push_back(q.op_h.retries);
      end
    end
    $display("agent %0d released %0d grants in cycle %0d and resent %0d requests", source_b,
             n_held, t_release, resent_ops.size());
    expect_that(resent_ops.size() > 0, $sformatf("agent %0d resent a request once released",
                                                 source_b));
    foreach (resent_ops[i]) wait_op(resent_ops[i]);
    wait_op(false_op);

    // the log names A once, never B
    expect_count(ERR_PROTOCOL, 1, 1, what);
    for (int t = 0; t < ERR_TYPES; t++) begin
      if (t != int'(ERR_PROTOCOL)) expect_count(t, 0, 0, what);
    end
    expect_first(ERR_PROTOCOL, false_op.line, 0, what);
    apb_read(REG_ERR_INFO, info);
    expect_that(int'(info[11:6]) == source_a, $sformatf(
                "%s: ERR_INFO names agent %0d, want %0d", what, info[11:6], source_a));
    expect_that(hn_model_bad_inputs() - bad_base == 1, $sformatf(
                "%s: the model saw %0d rule breaks, want 1", what,
                hn_model_bad_inputs() - bad_base));
    expect_that(hn_model_bad_input_src() == source_a, $sformatf(
                "%s: the model's rule break names agent %0d, want %0d", what,
                hn_model_bad_input_src(), source_a));

    // B's resends were taken as granted
    foreach (resent_ops[i]) begin
      hn_op op;
      op = resent_ops[i];
      expect_that(op.done && !op.error && op.retries == resent_retries[i], $sformatf(
                  "agent %0d's resent %s of %h: done %0d, error %0d, retried %0d times after its grant",
                  source_b, op.kind.name(), op.line, op.done, op.error,
                  op.retries - resent_retries[i]));
    end
    expect_that(false_op.done && !false_op.error, $sformatf("%s: completed without error", what));
    if (env.chk.errors > 0) begin
      $display("stopping at the first failed checks, %0d testbench errors", env.chk.errors);
      dump_open();
      end_test(0);
    end

    stop_traffic();
    $display("METRIC %s_retries=%0d", test_name, env.total_retries() - retries0);
    expect_that(env.total_retries() > retries0, "the traffic was retried, so the intake was full");
    foreach (traffic_ops[i]) begin
      expect_that(traffic_ops[i].done && !traffic_ops[i].error, $sformatf(
                  "agent %0d %s of %h completed without error", traffic_ops[i].agent,
                  traffic_ops[i].kind.name(), traffic_ops[i].line));
    end
    expect_count(ERR_PROTOCOL, 1, 1, {what, ", after the traffic"});
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "granted_other_source": test_granted_other_source(0);
      "granted_other_source_atomic": test_granted_other_source(1);
      "granted_other_source_slow_memory": test_granted_other_source(0, 1);
      default: ;
    endcase
  endtask
endclass
