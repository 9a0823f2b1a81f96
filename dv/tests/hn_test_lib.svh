// Helpers shared by every test: bring-up over APB, operations, traffic,
// waiting and the final checks. Tests act at the falling clock edge, so
// that they never race the models stepped at the rising one.
class hn_test_base;
  hn_cfg cfg;
  hn_env env;
  virtual hn_tb_if vif;
  string test_name;
  longint unsigned seed;
  bit test_over;
  longint test_cycle_limit = 2_000_000;
  int test_model_errors;

  localparam int SWEEP_BOUND_PER_BLOCK = 8;

  // Reservation defaults of the request queues
  localparam int RESV_WB_DEFAULT = 2;
  localparam int RESV_C1_DEFAULT = 1;
  localparam int RESV_C2_DEFAULT = 1;

  // STATUS fields
  localparam int STATUS_SWEEP_DONE = 1;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    cfg = c;
    env = e;
    vif = v;
    test_name = name;
    seed = s;
  endfunction

  function bit status_sweep_done(logic [31:0] status);
    return status[STATUS_SWEEP_DONE];
  endfunction

  function line_addr_t ln(longint idx);
    return cfg.line_of(lidx_t'(idx));
  endfunction

  function void expect_that(bit cond, string what);
    if (!cond) env.chk.error($sformatf("check failed: %s", what));
  endfunction

  function hn_op mk(aop_e kind, int agent, line_addr_t line);
    return env.new_op(kind, agent, line);
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge vif.clk);
  endtask

  // Reset the home and every model with it. Returns at the falling edge
  // just before the first cycle after reset, so that the next APB access
  // starts in that cycle.
  task reset_home(int cycles = 8);
    @(negedge vif.clk);
    env.rst_hold = cycles;
    repeat (cycles - 1) @(negedge vif.clk);
  endtask

  // APB, driven at the falling edge
  task apb_xfer(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                output logic [31:0] rdata, output bit slverr);
    int n;
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    n = 0;
    rdata = '0;
    slverr = 1'b0;
    do begin
      @(posedge vif.clk);
      n++;
    end while (!vif.pready && n < 64);
    if (vif.pready) begin
      rdata  = vif.prdata;
      slverr = vif.pslverr;
    end else begin
      env.chk.error($sformatf("APB access to %h got no PREADY", addr));
    end
    @(negedge vif.clk);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
  endtask

  task apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    logic [31:0] rd;
    bit err;
    apb_xfer(1'b1, addr, data, rd, err);
    if (err) env.chk.error($sformatf("APB write to %h answered with PSLVERR", addr));
  endtask

  task apb_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit err;
    apb_xfer(1'b0, addr, 32'h0, data, err);
    if (err) env.chk.error($sformatf("APB read of %h answered with PSLVERR", addr));
  endtask

  task program_home();
    cfg_t c;
    c = cfg.regs();
    apb_write(REG_DIR_BASE_LO, c.dir_base[31:0]);
    apb_write(REG_DIR_BASE_HI, 32'(c.dir_base[AXI_ADDR_W-1:32]));
    apb_write(REG_DIR_BLOCKS, c.dir_blocks);
    apb_write(REG_SLICE, 32'(c.slice));
    apb_write(REG_HASH0_LO, c.hash0[31:0]);
    apb_write(REG_HASH0_HI, 32'(c.hash0[LIDX_W-1:32]));
    apb_write(REG_HASH1_LO, c.hash1[31:0]);
    apb_write(REG_HASH1_HI, 32'(c.hash1[LIDX_W-1:32]));
    apb_write(REG_HASH2_LO, c.hash2[31:0]);
    apb_write(REG_HASH2_HI, 32'(c.hash2[LIDX_W-1:32]));
    hn_model_config(longint'(c.dir_base), longint'(c.dir_blocks), int'(c.slice), longint'(c.hash0),
                    longint'(c.hash1), longint'(c.hash2), RESV_WB_DEFAULT, RESV_C1_DEFAULT,
                    RESV_C2_DEFAULT);
  endtask

  // Sweep the carve-out, wait for it to finish, then enable the home
  task sweep_and_enable();
    logic [31:0] status;
    longint bound;
    longint t0;
    apb_write(REG_CTRL, 32'(1) << CTRL_SWEEP);
    bound = longint'(cfg.dir_blocks) * SWEEP_BOUND_PER_BLOCK + 2000;
    t0 = env.now;
    do begin
      wait_cycles(16);
      apb_read(REG_STATUS, status);
    end while (!status_sweep_done(
        status
    ) && env.now - t0 < bound);
    if (!status_sweep_done(status)) begin
      env.chk.error(
          $sformatf(
          "sweep of %0d blocks not done after %0d cycles (STATUS %h)", cfg.dir_blocks, bound, status
          ));
      finish_test();
    end
    env.enable_written = 1;
    apb_write(REG_CTRL, 32'(1) << CTRL_ENABLE);
    t0 = env.now;
    while (!all_credited() && env.now - t0 < 200) @(posedge vif.clk);
    if (!all_credited()) begin
      env.chk.error("home granted no REQ credits within 200 cycles of enable");
      finish_test();
    end
  endtask

  function bit all_credited();
    foreach (env.ag[i]) if (env.ag[i].crd_req == 0) return 0;
    return 1;
  endfunction

  task bring_up();
    reset_home();
    program_home();
    sweep_and_enable();
  endtask

  // Wait for one operation, failing it after the completion bound
  task wait_op(hn_op op);
    longint t0;
    t0 = env.now;
    while (!op.done && env.now - t0 < longint'(cfg.watchdog) + 1000) @(posedge vif.clk);
    if (!op.done) begin
      env.chk.error($sformatf(
                    "agent %0d %s line %h did not complete in %0d cycles",
                    op.agent,
                    op.kind.name(),
                    op.line,
                    cfg.watchdog + 1000
                    ));
    end
  endtask

  task do_op(hn_op op);
    env.push(op);
    wait_op(op);
  endtask

  task wait_ops(ref hn_op ops[$]);
    foreach (ops[i]) wait_op(ops[i]);
  endtask

  function hn_op start(aop_e kind, int agent, line_addr_t line);
    hn_op op;
    op = mk(kind, agent, line);
    if (kind == AOP_STORE) op.dword = dword_idx_t'(op.id % 8);
    env.push(op);
    return op;
  endfunction

  // Until an UPGRADE in flight has been invalidated
  task wait_lost(int agent, line_addr_t line);
    longint t0;
    t0 = env.now;
    while (env.now - t0 < 5000 && !(env.ag[agent].busy.exists(
        line
    ) && env.ag[agent].busy[line].lost))
      @(posedge vif.clk);
    expect_that(env.ag[agent].busy.exists(line) && env.ag[agent].busy[line].lost, $sformatf(
                "agent %0d's UPGRADE of line %h was invalidated", agent, line));
  endtask

  // Until an agent's inbound queues and outbound queues have drained
  task settle(int n = 200);
    wait_cycles(n);
  endtask

  function void expect_op(hn_op op, string how, cstate_e cs, string what);
    expect_that(op.done && !op.error, $sformatf("%s: completed without error", what));
    expect_that(op.how == how, $sformatf("%s: answered with %s, want %s", what, op.how, how));
    expect_that(op.final_state == cs, $sformatf(
                "%s: line ends in %s, want %s", what, cs_name(op.final_state), cs_name(cs)));
  endfunction

  function void expect_state(int agent, line_addr_t line, cstate_e cs, string what);
    expect_that(env.ag[agent].state(line) == cs, $sformatf(
                "%s: agent %0d holds line %h in %s, want %s",
                what,
                agent,
                line,
                cs_name(
                    env.ag[agent].state(line)
                ),
                cs_name(
                    cs
                )
                ));
  endfunction

  // The error log has nothing in it
  task check_no_error_logged(string what);
    logic [31:0] v;
    apb_read(REG_ERR_STATUS, v);
    expect_that(v == 0, $sformatf("%s: ERR_STATUS %h, want nothing logged", what, v));
  endtask

  // Blocking shorthands
  task load(int agent, line_addr_t line, output hn_op op);
    op = mk(AOP_LOAD, agent, line);
    do_op(op);
  endtask

  task ifetch(int agent, line_addr_t line, output hn_op op);
    op = mk(AOP_IFETCH, agent, line);
    do_op(op);
  endtask

  task store(int agent, line_addr_t line, output hn_op op);
    op = mk(AOP_STORE, agent, line);
    op.dword = dword_idx_t'(op.id % 8);
    do_op(op);
  endtask

  task evict(int agent, line_addr_t line, output hn_op op);
    op = mk(AOP_EVICT, agent, line);
    do_op(op);
  endtask

  // Wait until every model is idle for a while
  task wait_idle(int bound = 200000);
    longint t0;
    int quiet;
    t0 = env.now;
    quiet = 0;
    while (quiet < 64 && env.now - t0 < bound) begin
      @(posedge vif.clk);
      // A write that the home holds on AW or W while the memory model stalls
      // AWREADY or WREADY is still owed, though no model has it yet
      if (env.idle() && !env.mem.prev.awvalid && !env.mem.prev.wvalid && !env.mem.prev.arvalid)
        quiet++;
      else quiet = 0;
    end
    if (quiet < 64) begin
      env.chk.error($sformatf("testbench not idle after %0d cycles", bound));
      dump_open();
    end
  endtask

  function void dump_open();
    foreach (env.ag[i]) begin
      hn_agent a;
      a = env.ag[i];
      if (!a.idle()) begin
        $display("  agent %0d: %0d ops queued, %0d requests in flight", i, a.ops.size(),
                 a.by_txn.size());
        $display("    to the home: req %0d rsp %0d dat %0d, credits %0d %0d %0d", a.req_q.size(),
                 a.rsp_q.size(), a.dat_q.size(), a.crd_req, a.crd_rsp, a.crd_dat);
        foreach (a.by_txn[t]) begin
          $display("    txn %0d %s line %h since cycle %0d%s", t, a.by_txn[t].op.name(),
                   a.by_txn[t].line, a.by_txn[t].t_start,
                   a.by_txn[t].waiting_grant ? " (waiting for a grant)" : "");
        end
      end
    end
  endfunction

  // A cached copy that the model's directory does not account for
  function void check_directory();
    int n;
    n = 0;
    foreach (env.chk.touched[line]) begin
      int ds;
      int own;
      agent_vec_t sh;
      agent_vec_t em;
      agent_vec_t s;
      ds  = hn_model_dir_state(longint'(line));
      own = hn_model_dir_owner(longint'(line));
      sh  = agent_vec_t'(hn_model_dir_holders(longint'(line)));
      em  = '0;
      s   = '0;
      foreach (env.ag[a]) begin
        cstate_e cs;
        cs = env.ag[a].state(line);
        if (cs == CS_E || cs == CS_M) em[a] = 1'b1;
        if (cs == CS_S) s[a] = 1'b1;
      end
      if (em != 0 && (ds != int'(DIR_P) || own < 0 || em != (agent_vec_t'(1) << own))) begin
        env.chk.error(
            $sformatf(
            "line %h: agents %h hold E/M, directory state %0d owner %0d", line, em, ds, own));
      end
      if (s != 0 && (ds != int'(DIR_S) || (s & ~sh) != 0)) begin
        env.chk.error($sformatf(
                      "line %h: agents %h hold S, directory state %0d covers %h", line, s, ds, sh
                      ));
      end
      if (ds == int'(DIR_P) && (own < 0 || !em[own])) begin
        env.chk.error($sformatf("line %h: directory owner %0d holds no E/M copy", line, own));
      end
      if (ds == int'(DIR_PS)) env.chk.error($sformatf("line %h: directory in PS at rest", line));
      n++;
    end
    $display("directory compared on %0d lines", n);
  endfunction

  // Final checks and the result line
  task finish_test();
    int errs;
    wait_idle();
    check_directory();
    foreach (env.ag[i]) env.ag[i].check_grants_used();
    test_model_errors = hn_model_finish(env.now);
    errs = env.chk.errors;
    $display("cycles %0d, requests %0d, retries %0d, grants %0d", env.now, env.n_req_hs,
             env.total_retries(), env.total_grants());
    $display("forwards %0d, responses %0d, data beats %0d to the agents", env.n_fwd, env.n_rsp_out,
             env.n_dat_out);
    $display("memory: %0d reads (%0d beats), %0d writes (%0d beats)", env.mem.n_ar,
             env.mem.n_r_beats, env.mem.n_aw, env.mem.n_w_beats);
    $display("memory: most in flight %0d reads and %0d writes", env.mem.max_rd_inflight,
             env.mem.max_wr_inflight);
    $display("testbench errors %0d, model errors %0d", errs, test_model_errors);
    end_test(errs == 0 && test_model_errors == 0);
  endtask

  task end_test(bit pass);
    test_over = 1;
    env.test_over = 1;
    if (pass) begin
      $display("TEST %s PASS", test_name);
      $finish;
    end else begin
      $display("TEST %s FAIL", test_name);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  // The cycle limit of a test, checked by the testbench at every edge
  function void time_out();
    env.chk.error($sformatf("test ran past %0d cycles", test_cycle_limit));
    dump_open();
    test_over = 1;
    env.test_over = 1;
    $display("TEST %s FAIL", test_name);
    $fatal(1, "test %s ran past its cycle limit", test_name);
  endfunction

  // Each test group runs the tests it knows
  virtual function bit knows(string name);
    return 0;
  endfunction

  virtual task run_named(string name);
  endtask

  task run_test(string name);
    if (!knows(name)) begin
      $display("unknown test %s", name);
      end_test(0);
    end
    run_named(name);
  endtask

  // Op mix in percent: load, store, ifetch, evict, atomic (the rest)
  typedef struct {
    int load;
    int store;
    int ifetch;
    int evict;
  } mix_t;

  localparam mix_t MIX_DEFAULT = '{load: 40, store: 30, ifetch: 10, evict: 20};
  localparam mix_t MIX_AMO = '{load: 38, store: 28, ifetch: 10, evict: 18};

  // Random operations for every agent: pct_shared of them on a small set of
  // lines every agent uses, the rest on lines of the agent's own
  function void gen_ops(hn_rng r, int per_agent, longint shared_base, int shared_n,
                        longint own_base, int own_n, int pct_shared, mix_t mix, ref hn_op ops[$],
                        input longint stride = 1);
    for (int k = 0; k < per_agent; k++) begin
      for (int a = 0; a < cfg.agents; a++) begin
        hn_op op;
        longint idx;
        int p;
        aop_e kind;
        if (r.pct(pct_shared)) idx = shared_base + longint'(r.below(shared_n));
        else idx = own_base + longint'(a) * own_n + longint'(r.below(own_n));
        p = int'(r.below(100));
        if (p < mix.load) kind = AOP_LOAD;
        else if (p < mix.load + mix.store) kind = AOP_STORE;
        else if (p < mix.load + mix.store + mix.ifetch) kind = AOP_IFETCH;
        else if (p < mix.load + mix.store + mix.ifetch + mix.evict) kind = AOP_EVICT;
        else kind = AOP_ATOMIC;
        op = mk(kind, a, ln(idx * stride + (stride > 1 ? 3 : 0)));
        op.dword = dword_idx_t'(r.below(8));
        op.qos = qos_t'(r.below(QOS_CLASSES));
        op.value = r.next();
        if (kind == AOP_ATOMIC) begin
          op.amo = amo_op_e'(r.below(7));
          // CAS mostly against small values, so some succeed on fresh lines
          op.compare = r.pct(50) ? 64'(r.below(4)) : r.next();
          if (r.pct(30)) op.value = 64'(r.below(4));
        end
        env.push(op);
        ops.push_back(op);
      end
    end
  endfunction

  // Back-pressure everywhere
  function void stress_settings(hn_rng r);
    cfg.fwd_ready_pct = 70;
    cfg.rsp_out_ready_pct = 70;
    cfg.dat_out_ready_pct = 70;
    cfg.agent_delay_max = 3;
    cfg.a2a_delay_min = 1;
    cfg.a2a_delay_max = 8;
    for (int a = 0; a < cfg.agents; a++) cfg.out_delay[a] = r.range(0, 3);
    cfg.max_outstanding = 8;
    cfg.cache_cap = 24;
    env.mem.ar_ready_pct = 70;
    env.mem.aw_ready_pct = 70;
    env.mem.w_ready_pct = 70;
    env.mem.rd_lat_min = 20;
    env.mem.rd_lat_max = 200;
    env.mem.b_lat_min = 5;
    env.mem.b_lat_max = 60;
    env.io.r_ready_pct = 70;
    env.io.b_ready_pct = 70;
  endfunction

  task wait_all(ref hn_op ops[$], input longint bound);
    longint t0;
    int open;
    t0 = env.now;
    do begin
      wait_cycles(64);
      open = 0;
      foreach (ops[i]) if (!ops[i].done) open++;
    end while (open > 0 && env.now - t0 < bound);
    if (open > 0) begin
      env.chk.error($sformatf("%0d operations still open after %0d cycles", open, bound));
      dump_open();
    end
  endtask

  // A random I/O transfer on one of the lines, a write only where no other
  // write to its line is in flight
  function hn_io_op random_io_op(hn_rng r, longint base, int lines);
    hn_io_op op;
    line_addr_t line;
    lidx_t l;
    line = ln(base + longint'(r.below(lines)));
    l = line_index(line);
    op = new();
    op.write = r.pct(50) && !env.chk.io_pend.exists(l);
    op.id = int'(r.below(1 << IO_ID_W));
    op.beats = r.pct(50) ? 2 : 1;
    op.addr = {line, 6'd0};
    if (op.beats == 1 && r.pct(50)) op.addr[5] = 1'b1;
    if (op.write) begin
      op.wdata = {r.next(), r.next(), r.next(), r.next(), r.next(), r.next(), r.next(), r.next()};
      op.wstrb = '0;
      for (int b = 0; b < op.beats; b++) begin
        int pos;
        logic [STRB_W-1:0] sb;
        pos = int'(op.addr[5]) + b;
        sb = r.pct(50) ? '1 : STRB_W'(r.next());
        op.wstrb[pos*STRB_W+:STRB_W] = sb;
      end
    end
    return op;
  endfunction

  // Random I/O transfers on the shared lines, one write in flight per line
  task io_traffic(hn_rng r, int count, longint base, int lines, int gap);
    for (int k = 0; k < count; k++) begin
      wait_cycles(r.range(1, gap));
      while (env.io.n_open >= 8) @(posedge vif.clk);
      env.io.push(random_io_op(r, base, lines));
    end
  endtask
endclass
