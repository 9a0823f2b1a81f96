// The request intake under saturation: I/O and RAS waits, granted resends
// without a grant and reservations raised in traffic
class hn_test_intake extends hn_test_errors;
  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"io_ras_wait", "granted_without_grant", "reserve_in_traffic"};
  endfunction

  // I/O and RAS beside saturating agents
  localparam int STARVE_PER_KIND = 6;
  localparam int STARVE_IO_OPEN = 40;
  localparam int STARVE_MEM_MIN = 200;
  localparam int STARVE_MEM_MAX = 400;
  localparam int STARVE_WARM = 1000;
  localparam int STARVE_PATIENCE = 20000;
  localparam int STARVE_OWN_LINES = 256;
  localparam int STARVE_SHARED_LINES = 64;
  localparam int STARVE_SHARED_PCT = 20;
  // Cycles from the MAINT_CMD write to the flush's request, and from its
  // completion to the read that finds BUSY clear
  localparam int APB_SLACK = 16;

  // Granted resends without a grant
  localparam int FALSE_GRANTS = 10;
  localparam int LEGAL_PER_CLASS = 4;
  localparam int LEGAL_CYCLES = 4000;

  // RESERVE raised in traffic
  localparam logic [31:0] RESERVE_RAISED = 32'h0000_0102;
  localparam int RAISED_WB = 2;
  localparam int RAISED_C1 = 1;
  localparam int RAISED_C2 = 0;
  localparam int RESERVE_PER_KIND = 12;
  localparam int RESERVE_WARM = 2000;
  localparam int RESERVE_PROBES = 8;
  localparam int PROBE_GAP = 100;

  localparam int DRAIN_BOUND = 400000;

  // ---------------------------------------------------------------------
  // Traffic kept up until traffic_on clears
  // ---------------------------------------------------------------------
  bit traffic_on;
  int traffic_running;
  hn_op traffic_ops[$];
  hn_io_op io_ops[$];

  // Lines each agent may own from base up, at most most of them, so that
  // every range stays below the carve-out
  function int own_lines(longint base, int most);
    longint fit;
    fit = (longint'(cfg.usable_lines()) - base) / longint'(cfg.agents);
    return fit < longint'(most) ? int'(fit) : most;
  endfunction

  function hn_op traffic_op(hn_rng r, aop_e kind, int a, int qos, longint own_base, int own_n,
                            longint shared_base, int shared_n, int pct_shared);
    hn_op op;
    longint idx;
    if (shared_n > 0 && r.pct(pct_shared)) idx = shared_base + longint'(r.below(shared_n));
    else idx = own_base + longint'(a) * own_n + longint'(r.below(own_n));
    op = mk(kind, a, ln(idx));
    op.qos = qos_t'(qos);
    op.dword = dword_idx_t'(r.below(8));
    op.value = r.next();
    if (kind == AOP_ATOMIC) begin
      op.amo = amo_op_e'(r.below(7));
      op.compare = r.pct(50) ? 64'(r.below(4)) : r.next();
    end
    return op;
  endfunction

  // Agents first to last keep up to per_kind operations of every kind and
  // class below classes open
  task agent_traffic(hn_rng r, int first, int last, aop_e kinds[$], int classes, int per_kind,
                     longint own_base, int own_n, longint shared_base, int shared_n,
                     int pct_shared);
    hn_op open[int][$];
    traffic_running++;
    while (traffic_on) begin
      for (int a = first; a <= last; a++)
      foreach (kinds[k])
      for (int c = 0; c < classes; c++) begin
        int key;
        key = (a * kinds.size() + k) * QOS_CLASSES + c;
        for (int i = open[key].size() - 1; i >= 0; i--) if (open[key][i].done) open[key].delete(i);
        while (open[key].size() < per_kind) begin
          hn_op op;
          op = traffic_op(r, kinds[k], a, c, own_base, own_n, shared_base, shared_n, pct_shared);
          env.push(op);
          open[key].push_back(op);
          traffic_ops.push_back(op);
        end
      end
      wait_cycles(4);
    end
    traffic_running--;
  endtask

  // The I/O port with up to max_open transfers open
  task io_keep(hn_rng r, int max_open, longint base, int lines);
    traffic_running++;
    while (traffic_on) begin
      if (env.io.n_open < max_open) begin
        hn_io_op op;
        op = random_io_op(r, base, lines);
        env.io.push(op);
        io_ops.push_back(op);
      end
      @(posedge vif.clk);
    end
    traffic_running--;
  endtask

  // Stop the traffic, then wait for every operation it started
  task stop_traffic();
    traffic_on = 0;
    while (traffic_running > 0) @(posedge vif.clk);
    wait_all(traffic_ops, DRAIN_BOUND);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------
  // I/O and RAS at a saturated intake
  // ---------------------------------------------------------------------

  // A flush or invalidate of one line, timed from the MAINT_CMD write to the
  // first read that finds BUSY clear. If it is still busy after
  // STARVE_PATIENCE cycles the traffic is stopped so that it can finish.
  task timed_maint(bit inval, line_addr_t x, output longint took, output bit in_traffic);
    logic [31:0] v;
    longint t0;
    apb_write(REG_MAINT_ADDR_LO, x[31:0]);
    apb_write(REG_MAINT_ADDR_HI, 32'(x[LINE_W-1:32]));
    hn_model_maint(env.now, int'(inval), longint'(line_index(x)), longint'(line_index(x)));
    apb_write(REG_MAINT_CMD, MAINT_GO | (inval ? MAINT_INVAL : 0));
    t0 = env.now;
    do apb_read(REG_MAINT_CMD, v); while ((v & MAINT_GO) != 0 && env.now - t0 < STARVE_PATIENCE);
    in_traffic = (v & MAINT_GO) == 0;
    if (!in_traffic) begin
      traffic_on = 0;
      do apb_read(REG_MAINT_CMD, v); while ((v & MAINT_GO) != 0 && env.now - t0 < MAINT_BOUND);
    end
    took = env.now - t0;
    expect_that((v & MAINT_GO) == 0, $sformatf(
                "maintenance of line %h still busy after %0d cycles", x, MAINT_BOUND));
    hn_model_maint_done(env.now);
  endtask

  longint maint_took[2];

  task starve_phase(hn_rng r, bit inval, line_addr_t x);
    longint took;
    bit in_traffic;
    string name;
    name = inval ? "invalidate" : "flush";
    traffic_on = 1;
    fork
      agent_traffic(r, 0, cfg.agents - 1, '{AOP_LOAD, AOP_IFETCH, AOP_STORE, AOP_EVICT, AOP_ATOMIC},
                    QOS_CLASSES, STARVE_PER_KIND, 8000, own_lines(8000, STARVE_OWN_LINES), 4000,
                    STARVE_SHARED_LINES, STARVE_SHARED_PCT);
      io_keep(r, STARVE_IO_OPEN, 4000, STARVE_SHARED_LINES);
    join_none
    wait_cycles(STARVE_WARM);
    timed_maint(inval, x, took, in_traffic);
    $display("METRIC io_ras_wait_%s=%0d", name, took);
    expect_that(in_traffic, $sformatf(
                "%s of an unused line still busy after %0d cycles of traffic, done %0d cycles after its write once the traffic stopped",
                name, STARVE_PATIENCE, took));
    maint_took[inval] = took;
    stop_traffic();
  endtask

  // I/O transfers whose address handshake came before transfer i's and
  // which were still open then
  function int io_ahead(int i);
    int n;
    n = 0;
    foreach (io_ops[j]) begin
      if (j != i && io_ops[j].t_issue < io_ops[i].t_issue && io_ops[j].t_done > io_ops[i].t_issue)
        n++;
    end
    return n;
  endfunction

  // An I/O or RAS request waits at most ceil((4 x AGENTS + 3) / (TRACKERS
  // - R)) x H + 1 cycles for its tracker at a saturated intake, H being the
  // longest a tracker stays claimed and R the reservations. We take
  // H as the longest hold seen at the ports, and allow each operation one
  // such wait and one hold of its own. An I/O transfer also waits for every
  // transfer accepted before it that is still open, each in its turn.
  task test_io_ras_wait();
    hn_rng r;
    longint hold;
    longint wait_bound;
    longint maint_bound;
    longint worst_excess;
    int worst_at;
    int retries0;
    r = new(seed * 61 + 43);
    bring_up();
    env.mem.rd_lat_min = STARVE_MEM_MIN;
    env.mem.rd_lat_max = STARVE_MEM_MAX;
    env.mem.b_lat_min = STARVE_MEM_MIN;
    env.mem.b_lat_max = STARVE_MEM_MAX;
    cfg.max_outstanding = 5 * QOS_CLASSES * STARVE_PER_KIND;
    env.time_holds = 1;
    env.max_hold = 0;
    retries0 = env.total_retries();

    starve_phase(r, 0, ln(3000));
    starve_phase(r, 1, ln(3001));

    hold = env.max_hold;
    begin
      int freed;
      int per_turn;
      freed = 4 * cfg.agents + 3;
      per_turn = cfg.trackers - (RESV_WB_DEFAULT + RESV_C1_DEFAULT + RESV_C2_DEFAULT);
      wait_bound = longint'((freed + per_turn - 1) / per_turn) * hold + 1;
    end
    maint_bound = wait_bound + hold + APB_SLACK;
    $display("METRIC io_ras_wait_longest_hold=%0d", hold);
    $display("METRIC io_ras_wait_maint_bound=%0d", maint_bound);
    $display("METRIC io_ras_wait_retries=%0d", env.total_retries() - retries0);
    expect_that(env.total_retries() > retries0, "the agents were retried, so the intake was full");
    expect_that(maint_took[0] <= maint_bound, $sformatf(
                "flush of an unused line took %0d cycles, bound %0d", maint_took[0], maint_bound));
    expect_that(maint_took[1] <= maint_bound, $sformatf(
                "invalidate of an unused line took %0d cycles, bound %0d", maint_took[1],
                maint_bound));

    worst_excess = 0;
    worst_at = -1;
    foreach (io_ops[i]) begin
      longint excess;
      expect_that(io_ops[i].done, $sformatf("I/O transfer to %h completed", io_ops[i].addr));
      excess = io_ops[i].t_done - io_ops[i].t_issue -
          (longint'(io_ahead(i) + 1) * wait_bound + hold);
      if (io_ops[i].done && (worst_at < 0 || excess > worst_excess)) begin
        worst_excess = excess;
        worst_at = i;
      end
    end
    $display("METRIC io_ras_wait_io_transfers=%0d", io_ops.size());
    if (worst_at >= 0) begin
      string kind;
      hn_io_op op;
      op = io_ops[worst_at];
      kind = op.write ? "write" : "read";
      $display("METRIC io_ras_wait_io_worst=%0d", op.t_done - op.t_issue);
      $display("METRIC io_ras_wait_io_worst_bound=%0d", op.t_done - op.t_issue - worst_excess);
      expect_that(worst_excess <= 0, $sformatf(
                  "I/O %s of %h with %0d transfers open ahead waited %0d cycles from its address handshake, bound %0d",
                  kind, op.addr, io_ahead(worst_at), op.t_done - op.t_issue,
                  op.t_done - op.t_issue - worst_excess));
    end
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Requests marked granted with no grant, then legal saturation
  // ---------------------------------------------------------------------
  task test_granted_without_grant();
    hn_rng r;
    int a;
    int bad_base;
    int retries0;
    r = new(seed * 67 + 47);
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    bad_base = hn_model_bad_inputs();
    a = cfg.agents - 1;

    // one at a time, each served from I and logged naming the agent
    for (int i = 0; i < FALSE_GRANTS; i++) begin
      hn_op op;
      logic [31:0] info;
      string what;
      what = $sformatf("%s %0d marked granted without a grant", i % 2 ? "GETX" : "GETS", i);
      wait_idle();
      clear_log();
      mark_counts();
      op = mk(i % 2 ? AOP_STORE : AOP_LOAD, a, ln(2000 + i));
      op.mark_granted = 1;
      op.qos = qos_t'(i % QOS_CLASSES);
      do_op(op);
      $display("%s: answered with %s in cycle %0d after %0d retries", what, op.how, env.now,
               op.retries);
      expect_op(op, "DATA_E", i % 2 ? CS_M : CS_E, what);
      expect_that(op.retries == 0, $sformatf("%s: served without a RETRY at an idle home", what));
      wait_idle();
      expect_count(ERR_PROTOCOL, 1, 1, what);
      for (int t = 0; t < ERR_TYPES; t++) begin
        if (t != int'(ERR_PROTOCOL)) expect_count(t, 0, 0, what);
      end
      expect_first(ERR_PROTOCOL, op.line, 0, what);
      apb_read(REG_ERR_INFO, info);
      expect_that(int'(info[11:6]) == a, $sformatf(
                  "%s: ERR_INFO names agent %0d, want %0d", what, info[11:6], a));
      expect_that(hn_model_bad_inputs() - bad_base == i + 1, $sformatf(
                  "%s: the model saw %0d rule breaks, want %0d", what,
                  hn_model_bad_inputs() - bad_base, i + 1));
    end

    // every agent reads until the intake is full
    $display("%0d requests marked granted without a grant served, the model saw %0d rule breaks",
             FALSE_GRANTS, hn_model_bad_inputs() - bad_base);
    clear_log();
    retries0 = env.total_retries();
    cfg.max_outstanding = QOS_CLASSES * LEGAL_PER_CLASS;
    traffic_on = 1;
    fork
      agent_traffic(r, 0, cfg.agents - 1, '{AOP_LOAD}, QOS_CLASSES, LEGAL_PER_CLASS, 3000,
                    own_lines(3000, 1024), 0, 0, 0);
    join_none
    wait_cycles(LEGAL_CYCLES);
    stop_traffic();
    $display("METRIC granted_without_grant_retries=%0d", env.total_retries() - retries0);
    expect_that(env.total_retries() > retries0, "the legal reads were retried, so the intake was full");
    foreach (traffic_ops[i]) begin
      expect_that(traffic_ops[i].done && !traffic_ops[i].error, $sformatf(
                  "agent %0d read of %h completed without error", traffic_ops[i].agent,
                  traffic_ops[i].line));
    end
    check_no_error_logged("legal reads after the granted requests without a grant");
    expect_that(hn_model_bad_inputs() - bad_base == FALSE_GRANTS, $sformatf(
                "the model saw %0d rule breaks, want %0d", hn_model_bad_inputs() - bad_base,
                FALSE_GRANTS));
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // RESERVE raised from zero while class 0 fills the trackers
  // ---------------------------------------------------------------------
  task model_reserve(int wb, int c1, int c2);
    cfg_t c;
    c = cfg.regs();
    hn_model_config(longint'(c.dir_base), longint'(c.dir_blocks), int'(c.slice), longint'(c.hash0),
                    longint'(c.hash1), longint'(c.hash2), wb, c1, c2);
  endtask

  // Class-0 requests of agents first to last that hold a tracker as seen
  // at the ports: from the first data beat or the grant to COMP_ACK
  function int class0_held(int first, int last);
    int n;
    n = 0;
    for (int a = first; a <= last; a++) begin
      foreach (env.ag[a].by_txn[t]) begin
        hn_req q;
        q = env.ag[a].by_txn[t];
        if (q.qos == 0 && q.op != REQ_PUTX && q.op != REQ_EJECT && (q.resent || q.beats != 0))
          n++;
      end
    end
    return n;
  endfunction

  task test_reserve_in_traffic();
    hn_rng r;
    int prober;
    int held_limit;
    int most_before;
    int most_after;
    bit watch;
    bit checking;
    hn_req open_at_raise[$];
    longint t_raise;
    int retries0;
    r = new(seed * 71 + 53);
    prober = cfg.agents - 1;
    held_limit = cfg.trackers - (RAISED_WB + RAISED_C1 + RAISED_C2);

    reset_home();
    program_home();
    apb_write(REG_RESERVE, 0);
    model_reserve(0, 0, 0);
    sweep_and_enable();
    cfg.max_outstanding = 2 * RESERVE_PER_KIND;

    // class 0 from every agent but the prober
    traffic_on = 1;
    fork
      agent_traffic(r, 0, prober - 1, '{AOP_LOAD, AOP_STORE}, 1, RESERVE_PER_KIND, 10000,
                    own_lines(10000, 2048), 0, 0, 0);
    join_none
    most_before = 0;
    most_after = 0;
    watch = 1;
    checking = 0;
    fork
      while (watch) begin
        int n;
        @(negedge vif.clk);
        n = class0_held(0, prober - 1);
        if (!checking && n > most_before) most_before = n;
        if (checking && n > most_after) most_after = n;
      end
    join_none
    wait_cycles(RESERVE_WARM);
    retries0 = env.total_retries();
    expect_that(retries0 > 0, "class 0 was retried before the write, so the intake was full");

    // the raise, with the requests then open left to finish
    model_reserve(RAISED_WB, RAISED_C1, RAISED_C2);
    apb_write(REG_RESERVE, RESERVE_RAISED);
    t_raise = env.now;
    $display("RESERVE raised to %h in cycle %0d with %0d class-0 trackers held", RESERVE_RAISED,
             t_raise, class0_held(0, prober - 1));
    wait_cycles(8);
    for (int a = 0; a < prober; a++) begin
      foreach (env.ag[a].by_txn[t]) open_at_raise.push_back(env.ag[a].by_txn[t]);
    end
    foreach (open_at_raise[i]) begin
      hn_req q;
      longint t0;
      q = open_at_raise[i];
      t0 = env.now;
      while (env.ag[q.op_h.agent].by_txn.exists(q.txn) && env.ag[q.op_h.agent].by_txn[q.txn] == q &&
             env.now - t0 < cfg.watchdog)
        @(posedge vif.clk);
    end
    $display("METRIC reserve_in_traffic_settle=%0d", env.now - t_raise);
    checking = 1;

    // class 1 finds its reserved tracker while class 0 stays retried
    for (int i = 0; i < RESERVE_PROBES; i++) begin
      hn_op op;
      string what;
      what = $sformatf("class-1 GETS %0d after RESERVE was raised", i);
      op = mk(AOP_LOAD, prober, ln(9000 + i));
      op.qos = 1;
      do_op(op);
      expect_op(op, "DATA_E", CS_E, what);
      expect_that(op.retries == 0, $sformatf("%s: retried %0d times, want none", what, op.retries));
      wait_cycles(PROBE_GAP);
    end
    $display("METRIC reserve_in_traffic_retries_after=%0d", env.total_retries() - retries0);
    expect_that(env.total_retries() > retries0, "class 0 was still retried beside the probes");
    stop_traffic();
    watch = 0;
    $display("METRIC reserve_in_traffic_class0_held_before=%0d", most_before);
    $display("METRIC reserve_in_traffic_class0_held_after=%0d", most_after);
    expect_that(most_after <= held_limit, $sformatf(
                "class 0 held %0d trackers once the raised reservations were met, at most %0d",
                most_after, held_limit));
    foreach (traffic_ops[i]) begin
      expect_that(traffic_ops[i].done && !traffic_ops[i].error, $sformatf(
                  "agent %0d %s of %h completed without error", traffic_ops[i].agent,
                  traffic_ops[i].kind.name(), traffic_ops[i].line));
    end
    check_no_error_logged("RESERVE raised in traffic");
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "io_ras_wait": test_io_ras_wait();
      "granted_without_grant": test_granted_without_grant();
      "reserve_in_traffic": test_reserve_in_traffic();
      default: ;
    endcase
  endtask
endclass

// Read bandwidth with every read a class-0 GETS
class hn_test_read_bw_class extends hn_test_perf;
  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"read_bw_one_class_warm", "read_bw_one_class_cold", "read_bw_walk"};
  endfunction

  localparam int WALK_BLOCKS = 900;
  localparam int LINES_PER_BLOCK = 16;

  // Both beats of a line back to back, and every agent resends ahead of
  // its new requests
  task test_read_bw_one_class(bit cold);
    hn_rng r;
    int next[$];
    r = new(seed * 29 + 13);
    read_bw_setup(cold, r, next);
    env.mem.interleave = 0;
    foreach (env.ag[a]) env.ag[a].resend_first = 1;
    foreach (next[i]) begin
      hn_op op;
      op = mk(AOP_LOAD, i % cfg.agents, ln(next[i]));
      op.qos = 0;
      env.push(op);
    end
    read_bw_measure(cold ? "read_bw_one_class_cold" : "read_bw_one_class_warm");
    finish_test();
  endtask

  // The warm blocks read one after another, each by all agents at once.
  // Agent a reads line (a + B) mod 16 of block B, and the agent whose line
  // would be line 0 (read by the warm-up) skips the block.
  task test_read_bw_walk();
    cfg.place_carveout(1024);
    bring_up();
    perf_memory();
    cfg.max_outstanding = 4;
    cfg.cache_cap = 0;
    read_bw_warm_blocks(WALK_BLOCKS);
    env.mem.interleave = 0;
    foreach (env.ag[a]) env.ag[a].resend_first = 1;
    for (int b = 0; b < WALK_BLOCKS; b++) begin
      for (int a = 0; a < cfg.agents; a++) begin
        hn_op op;
        int line;
        line = (a + b) % LINES_PER_BLOCK;
        if (line == 0) continue;
        op = mk(AOP_LOAD, a, ln(longint'(b) * LINES_PER_BLOCK + line));
        op.qos = 0;
        env.push(op);
      end
    end
    read_bw_measure("read_bw_walk");
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "read_bw_one_class_warm": test_read_bw_one_class(0);
      "read_bw_one_class_cold": test_read_bw_one_class(1);
      "read_bw_walk": test_read_bw_walk();
      default: ;
    endcase
  endtask
endclass
