// Directed tests from the design review and the protocol models
class hn_test_directed extends hn_test_perf;

  // Reads held back by the memory until a test releases them
  localparam int HOLD = 1_000_000;
  localparam int NORMAL_LATENCY = 120;
  localparam int SETUP_BOUND = 4000;

  // Grant before RETRY and atomic retry
  localparam int GRANT_ROUNDS = 2;
  localparam int GRANT_HOLD = 64;

  // EJECT followed by another agent's write
  localparam int EJECT_LINES = 8;
  localparam int EJECT_WINDOW = 300;

  // Park on an installed fill: the REQ handshake of the second lookup is
  // swept against the last beat of the block fill
  localparam int PARK_OFFSET_FIRST = -16;
  localparam int PARK_OFFSET_LAST = 12;
  localparam int PARK_COVER_FIRST = -14;
  localparam int PARK_COVER_LAST = 11;
  localparam int PARK_BOUND = 2 * NORMAL_LATENCY + 200;

  // Posted entry writes with AWREADY low
  localparam int STRIDE_BLOCKS = 12;
  localparam int STRIDE_EXTRA = 4;
  localparam int AW_HOLD = 4000;

  // Fill behind a queued write-back
  localparam int FILL_ROUNDS = 4;
  localparam int FILL_STRIDE = 10;
  localparam int FILL_HOLD = 1000;

  // Read bandwidth with evictions
  localparam int EVICT_CACHE_LINES = 4;
  localparam int EVICT_SLOTS = 2;

  // Saturation
  localparam int SAT_OPS = 160;
  localparam int SAT_WARM = 1000;
  localparam int SAT_WINDOW = 4000;
  localparam int AGE_LIMIT_DEFAULT = 256;
  localparam int GRANT_WAIT_BOUND = 4 * AGE_LIMIT_DEFAULT;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"grant_before_retry", "atomic_retry", "eject_then_remote_write",
                        "park_on_installed_fill", "posted_write_stall", "saturation",
                        "read_bw_evict_clean", "read_bw_evict_dirty", "fill_behind_writeback"};
  endfunction

  // ---------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------

  // The k-th line from base (a multiple of 16) that is not a block's last
  // entry, which warm_blocks uses
  function longint nth_line(longint base, int k);
    return base + longint'(k / 15) * 16 + longint'(k % 15);
  endfunction

  // Bring the directory blocks of n lines from base into the directory cache
  task warm_blocks(longint base, int n);
    hn_op ops[$];
    for (longint b = base / 16; b <= nth_line(base, n - 1) / 16; b++) begin
      hn_op op;
      op = mk(AOP_LOAD, cfg.agents - 1, ln(b * 16 + 15));
      env.push(op);
      ops.push_back(op);
    end
    wait_all(ops, 100000);
    wait_idle();
  endtask

  function axi_addr_t block_addr(longint idx);
    return cfg.dir_base + axi_addr_t'(idx / 16) * 64;
  endfunction

  function hn_mem_rd find_read(axi_addr_t a);
    foreach (env.mem.rds[i]) if (env.mem.rds[i].addr == a) return env.mem.rds[i];
    return null;
  endfunction

  function bit read_open(hn_mem_rd r);
    foreach (env.mem.rds[i]) if (env.mem.rds[i] == r) return 1;
    return 0;
  endfunction

  function int writes_to(axi_addr_t a);
    return env.mem.n_aw_to.exists(a) ? env.mem.n_aw_to[a] : 0;
  endfunction

  function int strobed_to(axi_addr_t a);
    return env.mem.n_strobed_to.exists(a) ? env.mem.n_strobed_to[a] : 0;
  endfunction

  function bit is_line_read(hn_mem_rd r);
    return r.id[AXI_ID_W-1-:2] == 2'b00;
  endfunction

  function int line_reads_open();
    int n;
    n = 0;
    foreach (env.mem.rds[i]) if (is_line_read(env.mem.rds[i])) n++;
    return n;
  endfunction

  function void hold_reads();
    env.mem.rd_lat_min = HOLD;
    env.mem.rd_lat_max = HOLD;
  endfunction

  // The oldest line read still held, answered from the next cycle on
  function hn_mem_rd release_oldest_read();
    foreach (env.mem.rds[i]) begin
      if (is_line_read(env.mem.rds[i]) && env.mem.rds[i].due > env.now) begin
        env.mem.rds[i].due = env.now;
        return env.mem.rds[i];
      end
    end
    return null;
  endfunction

  function void release_reads();
    env.mem.rd_lat_min = NORMAL_LATENCY;
    env.mem.rd_lat_max = NORMAL_LATENCY;
    foreach (env.mem.rds[i]) if (env.mem.rds[i].due > env.now) env.mem.rds[i].due = env.now;
  endfunction

  task wait_line_reads(int n, string what);
    longint t0;
    t0 = env.now;
    while (line_reads_open() < n && env.now - t0 < SETUP_BOUND) @(negedge vif.clk);
    expect_that(line_reads_open() == n, $sformatf(
                "%s: %0d line reads held, want %0d", what, line_reads_open(), n));
  endtask

  // ---------------------------------------------------------------------
  // CRD_GRANT before its RETRY
  // ---------------------------------------------------------------------

  // Every class-0 tracker holds a read that the memory keeps back. Agent a's
  // GETS is retried, its RETRY is held in the agent while one read returns
  // and the freed tracker is granted to a, and only then is the RETRY let
  // through. The agent must keep the grant without resending, and use it
  // once the RETRY is in.
  task test_grant_before_retry();
    int fill;
    bring_up();
    fill = cfg.trackers - RESV_WB_DEFAULT - RESV_C1_DEFAULT - RESV_C2_DEFAULT;
    for (int round = 0; round < GRANT_ROUNDS; round++) begin
      hn_op fillers[$];
      hn_op op;
      longint base;
      longint t0;
      int retries;
      int kept;
      int a;
      a = round;
      base = 256 + longint'(round) * 1024;
      warm_blocks(base, fill + 1);
      hold_reads();
      retries = env.total_retries();
      kept = env.ag[a].n_grant_kept;

      // fill every class-0 tracker
      for (int k = 0; k < fill; k++) begin
        hn_op f;
        int   who;
        who = (a + 1 + k % (cfg.agents - 1)) % cfg.agents;
        f   = mk(AOP_LOAD, who, ln(nth_line(base, k)));
        env.push(f);
        fillers.push_back(f);
      end
      wait_line_reads(fill, "class-0 trackers filled");
      expect_that(env.total_retries() == retries, $sformatf(
                  "round %0d: %0d class-0 requests retried while filling the trackers",
                  round,
                  env.total_retries() - retries
                  ));

      // the RETRY is held back on its way to a
      env.ag[a].hold_rsp_op = RSP_RETRY;
      env.ag[a].hold_rsp_until = env.now + HOLD;
      op = mk(AOP_LOAD, a, ln(nth_line(base, fill)));
      env.push(op);
      t0 = env.now;
      while (env.ag[a].held_rsp.size() == 0 && env.now - t0 < SETUP_BOUND) @(negedge vif.clk);
      expect_that(
          env.ag[a].held_rsp.size() == 1, $sformatf(
          "round %0d: agent %0d's GETS was retried with every class-0 tracker busy", round, a));

      // a tracker frees and its grant overtakes the RETRY
      void'(release_oldest_read());
      t0 = env.now;
      while (env.ag[a].kept_grants.size() == 0 && env.now - t0 < SETUP_BOUND) @(negedge vif.clk);
      expect_that(env.ag[a].kept_grants.size() == 1 && env.ag[a].n_grant_kept == kept + 1,
                  $sformatf("round %0d: agent %0d holds the CRD_GRANT before its RETRY", round, a));
      wait_cycles(GRANT_HOLD);
      expect_that(!op.done && env.ag[a].kept_grants.size() == 1, $sformatf(
                  "round %0d: the retried GETS waits for its RETRY with the grant kept", round));

      env.ag[a].hold_rsp_until = env.now;
      release_reads();
      wait_op(op);
      wait_ops(fillers);
      expect_op(op, "DATA_E", CS_E, "GETS resent with a grant that came first");
      expect_that(op.retries == 1, $sformatf("GETS retried %0d times, want once", op.retries));
      expect_that(env.ag[a].kept_grants.size() == 0, $sformatf(
                  "round %0d: agent %0d used the grant it kept", round, a));
      wait_idle();
    end
    check_no_error_logged("grants ahead of their RETRY");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Operand store full
  // ---------------------------------------------------------------------

  // Eight atomics hold the operand store while the memory keeps their reads
  // back. Further atomics are retried although trackers are free, and each
  // is resent with an atomic-only grant once an atomic completes.
  task test_atomic_retry();
    bring_up();
    for (int extra = 1; extra <= GRANT_ROUNDS; extra++) begin
      hn_op held[$];
      hn_op late[$];
      int grants[AGENTS_MAX];
      longint base;
      longint t0;
      base = 4096 + longint'(extra) * 256;
      warm_blocks(base, AMO_CAP + extra);
      hold_reads();

      for (int k = 0; k < int'(AMO_CAP); k++) begin
        hn_op op;
        op = mk(AOP_ATOMIC, k % cfg.agents, ln(nth_line(base, k)));
        op.amo = amo_op_e'(k % 7);
        op.dword = dword_idx_t'(k);
        op.value = 64'(k + 1);
        op.compare = 64'(0);
        env.push(op);
        held.push_back(op);
      end
      wait_line_reads(AMO_CAP, "operand store filled");

      for (int k = 0; k < extra; k++) begin
        hn_op op;
        int   who;
        who = (k + 1) % cfg.agents;
        grants[who] = env.ag[who].n_grant_amo;
        op = mk(AOP_ATOMIC, who, ln(nth_line(base, int'(AMO_CAP) + k)));
        op.amo = AMO_ADD;
        op.value = 64'h100 + 64'(k);
        env.push(op);
        late.push_back(op);
      end
      t0 = env.now;
      while (env.now - t0 < SETUP_BOUND && (late[extra-1].retries == 0 || late[0].retries == 0))
      @(negedge vif.clk);
      foreach (late[k]) begin
        expect_that(late[k].retries == 1, $sformatf(
                    "atomic %0d beyond a full operand store retried %0d times, want once",
                    k,
                    late[k].retries
                    ));
      end
      wait_cycles(100);
      foreach (late[k]) expect_that(!late[k].done, "a retried atomic waits for its grant");

      // each completed atomic frees one operand entry for one atomic-only grant
      for (int k = 0; k < extra; k++) begin
        int n_done;
        void'(release_oldest_read());
        t0 = env.now;
        do begin
          @(negedge vif.clk);
          n_done = 0;
          foreach (held[j]) if (held[j].done) n_done++;
        end while (n_done <= k && env.now - t0 < SETUP_BOUND);
        expect_that(n_done == k + 1, $sformatf(
                    "%0d of the held atomics completed after %0d reads returned", n_done, k + 1));
      end
      t0 = env.now;
      while (env.now - t0 < SETUP_BOUND && line_reads_open() < int'(AMO_CAP)) @(negedge vif.clk);
      release_reads();
      wait_ops(held);
      wait_ops(late);
      foreach (held[k]) begin
        expect_that(held[k].done && !held[k].error && held[k].how == "ATOMIC_RESULT", $sformatf(
                    "atomic %0d holding the operand store completed with %s", k, held[k].how));
      end
      foreach (late[k]) begin
        int who;
        who = late[k].agent;
        expect_that(env.ag[who].n_grant_amo == grants[who] + 1, $sformatf(
                    "agent %0d got %0d atomic-only grants, want 1",
                    who,
                    env.ag[who].n_grant_amo - grants[who]
                    ));
        expect_that(late[k].done && !late[k].error && late[k].how == "ATOMIC_RESULT", $sformatf(
                    "retried atomic %0d completed with %s", k, late[k].how));
      end
      wait_idle();
    end
    check_no_error_logged("atomics beyond the operand store");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // EJECT, then another agent's write
  // ---------------------------------------------------------------------

  // Agent a's EJECT is served and its WB_ACK held in the agent while agent b
  // writes the line (a store after GETX, or an atomic). a must not read the
  // line before WB_ACK, and its next load sees b's value.
  task test_eject_then_remote_write();
    bring_up();
    for (int i = 0; i < EJECT_LINES; i++) begin
      hn_op op;
      hn_op ev;
      hn_op wr;
      hn_op ld;
      line_addr_t x;
      line_data_t g;
      logic [63:0] want;
      longint t0;
      int a;
      int b;
      a = i % cfg.agents;
      b = (i + 1) % cfg.agents;
      x = ln(900 + i);

      load(a, x, op);
      expect_op(op, "DATA_E", CS_E, "owner's GETS");
      env.ag[a].hold_rsp_op = RSP_WB_ACK;
      env.ag[a].hold_rsp_until = env.now + HOLD;
      ev = start(AOP_EVICT, a, x);
      t0 = env.now;
      while (env.ag[a].held_rsp.size() == 0 && env.now - t0 < SETUP_BOUND) @(negedge vif.clk);
      expect_that(env.ag[a].held_rsp.size() == 1, "the home answered the EJECT with WB_ACK");
      expect_state(a, x, CS_EVICT_E, "EJECT outstanding");

      if (i % 2 == 0) begin
        store(b, x, wr);
        expect_op(wr, "DATA_E", CS_M, "GETX after the home served the EJECT");
      end else begin
        wr = mk(AOP_ATOMIC, b, x);
        wr.amo = AMO_ADD;
        wr.dword = dword_idx_t'(i);
        wr.value = 64'h1_0000 + 64'(i);
        do_op(wr);
        expect_that(wr.done && !wr.error && wr.how == "ATOMIC_RESULT", $sformatf(
                    "atomic after the home served the EJECT completed with %s", wr.how));
      end

      ld = mk(AOP_LOAD, a, x);
      ld.dword = wr.dword;
      env.push(ld);
      wait_cycles(EJECT_WINDOW);
      expect_that(!ld.done, "no load from the line while its EJECT is outstanding");
      expect_that(!ev.done, "the EJECT is still outstanding");

      env.ag[a].hold_rsp_until = env.now;
      wait_op(ev);
      expect_op(ev, "WB_ACK", CS_I, "EJECT answered");
      wait_op(ld);
      g = env.chk.get(line_index(x));
      want = g[int'(ld.dword)*64+:64];
      expect_that(ld.done && !ld.error, "the load after the EJECT completed");
      expect_that(ld.how == (i % 2 == 0 ? "OWNER" : "DATA_E"), $sformatf(
                  "the load after the EJECT was answered with %s", ld.how));
      expect_that(ld.result == want, $sformatf(
                  "the load after the EJECT read %h, the remote write left %h", ld.result, want));
      wait_idle();
    end
    check_no_error_logged("EJECT then remote write");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Park on an installed fill
  // ---------------------------------------------------------------------

  // Agent 0 misses a block and parks on its pending way. The memory holds the
  // block fill, then returns it while agent 1 looks up another entry of the
  // same word. Each round moves agent 1's REQ handshake by one cycle against
  // the fill's last beat, over a range that puts its D0 stage before, at and
  // after the install for any fill-to-install delay up to 13 cycles.
  task test_park_on_installed_fill();
    bit seen[int];
    bring_up();
    for (int d = PARK_OFFSET_FIRST; d <= PARK_OFFSET_LAST; d++) begin
      hn_op o1;
      hn_op o2;
      hn_mem_rd fill;
      longint blk;
      longint t0;
      longint t_release;
      longint t_push;
      longint t_hs;
      longint t_last;
      bit pushed;
      bit released;
      blk  = 300 + longint'(d - PARK_OFFSET_FIRST);

      o1   = start(AOP_LOAD, 0, ln(blk * 16 + 1));
      fill = null;
      t0   = env.now;
      while (fill == null && env.now - t0 < SETUP_BOUND) begin
        @(negedge vif.clk);
        fill = find_read(block_addr(blk * 16));
      end
      expect_that(fill != null, $sformatf("block %0d is filled from memory", blk));
      if (fill == null) continue;
      fill.due = env.now + HOLD;
      wait_cycles(40);

      o2 = mk(AOP_LOAD, 1, ln(blk * 16 + 2));
      t_release = env.now + 40;
      t_push = t_release + d;
      pushed = 0;
      released = 0;
      t_hs = -1;
      t_last = -1;
      t0 = env.now;
      while ((t_hs < 0 || t_last < 0) && env.now - t0 < SETUP_BOUND) begin
        @(negedge vif.clk);
        if (!pushed && env.now >= t_push) begin
          env.push(o2);
          pushed = 1;
        end
        if (!released && env.now >= t_release) begin
          fill.due = env.now;
          released = 1;
        end
        if (pushed && t_hs < 0 && env.ag[1].ops.size() == 0 && env.ag[1].req_q.size() == 0)
          t_hs = env.now;
        if (released && t_last < 0 && !read_open(fill)) t_last = env.now;
      end
      expect_that(t_hs >= 0 && t_last >= 0, $sformatf(
                  "block %0d: second GETS and fill both seen (%0d, %0d)", blk, t_hs, t_last));
      seen[int'(t_hs-t_last)] = 1;
      $display(
          "park on installed fill: block %0d, REQ handshake %0d cycles after the last fill beat",
          blk, t_hs - t_last);

      while ((!o1.done || !o2.done) && env.now - t_last < PARK_BOUND) @(negedge vif.clk);
      expect_that(o1.done && o2.done, $sformatf(
                  "block %0d, offset %0d: both GETS complete within %0d cycles of the fill (%0d %0d)",
                  blk,
                  t_hs - t_last,
                  PARK_BOUND,
                  o1.done,
                  o2.done
                  ));
      wait_op(o1);
      wait_op(o2);
      expect_op(o1, "DATA_E", CS_E, "GETS that missed the block");
      expect_op(o2, "DATA_E", CS_E, "GETS of the same word near the install");
      wait_idle();
    end
    for (int k = PARK_COVER_FIRST; k <= PARK_COVER_LAST; k++) begin
      expect_that(seen.exists(k), $sformatf("offset %0d between fill and REQ was reached", k));
    end
    check_no_error_logged("lookups next to a fill install");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Posted entry writes with AWREADY low
  // ---------------------------------------------------------------------

  // Owners hold lines of many directory blocks in E or M, and other agents'
  // GETS leave every line in PS while the owners' replies are held back.
  // A stride of other blocks, with AWREADY low for long stretches, evicts
  // those blocks. With AWREADY held low the owners then reply, so every
  // RESOLVE misses and posts its entry write. After AWREADY returns, every
  // PS line is read again, which shows the entry that reached memory.
  task test_posted_write_stall();
    hn_op ops[$];
    line_addr_t xs[$];
    int owners;
    int readers;
    int nps;
    longint n_aw;
    int writes_before[$];
    int writes_mid[$];
    int strobed_mid[$];
    int evicted;
    int posted;
    cfg.place_carveout(4096);
    bring_up();
    owners = cfg.agents / 2;
    readers = cfg.agents - owners;
    nps = cfg.trackers / 2;

    // owners take the lines
    for (int i = 0; i < nps; i++) begin
      hn_op op;
      xs.push_back(ln((64 + longint'(i)) * 16 + 3));
      op = mk(i % 2 == 0 ? AOP_LOAD : AOP_STORE, i % owners, xs[i]);
      op.dword = dword_idx_t'(i);
      env.push(op);
      ops.push_back(op);
    end
    wait_all(ops, 100000);
    wait_idle();
    ops.delete();

    // every line into PS, the owners' replies held
    for (int o = 0; o < owners; o++) cfg.out_delay[o] = HOLD;
    for (int i = 0; i < nps; i++) begin
      hn_op op;
      op = mk(AOP_LOAD, owners + i % readers, xs[i]);
      env.push(op);
      ops.push_back(op);
    end
    wait_all(ops, 100000);
    foreach (ops[i]) expect_op(ops[i], "OWNER", CS_S, "GETS to a line in P");
    ops.delete();

    // a stride through the same sets evicts the blocks
    foreach (xs[i]) writes_before.push_back(writes_to(block_addr(line_index(xs[i]))));
    env.mem.stall_period = 2000;
    env.mem.stall_len = 1500;
    for (int k = 1; k <= STRIDE_BLOCKS; k++) begin
      for (int i = 0; i < nps; i++) begin
        hn_op   op;
        longint blk;
        blk = 64 + longint'(i) + longint'(k) * cfg.sets;
        op = mk(k % 2 == 0 ? AOP_STORE : AOP_LOAD, owners + (i + k) % readers, ln(blk * 16 + k));
        op.dword = dword_idx_t'(k);
        env.push(op);
        ops.push_back(op);
      end
    end
    wait_all(ops, 1_000_000);

    // AWREADY low, more dirty victims, then the owners reply
    env.mem.stall_period = 0;
    env.mem.aw_ready_pct = 0;
    env.mem.w_ready_pct = 0;
    n_aw = env.mem.n_aw;
    for (int k = STRIDE_BLOCKS + 1; k <= STRIDE_BLOCKS + STRIDE_EXTRA; k++) begin
      for (int i = 0; i < nps; i++) begin
        hn_op   op;
        longint blk;
        blk = 64 + longint'(i) + longint'(k) * cfg.sets;
        op  = mk(AOP_LOAD, owners + (i + k) % readers, ln(blk * 16 + k));
        env.push(op);
        ops.push_back(op);
      end
    end
    wait_cycles(500);
    foreach (xs[i]) begin
      writes_mid.push_back(writes_to(block_addr(line_index(xs[i]))));
      strobed_mid.push_back(strobed_to(block_addr(line_index(xs[i]))));
    end
    for (int o = 0; o < owners; o++) begin
      cfg.out_delay[o] = 0;
      foreach (env.ag[o].rsp_q_t[j]) env.ag[o].rsp_q_t[j] = env.now;
      foreach (env.ag[o].dat_q_t[j]) env.ag[o].dat_q_t[j] = env.now;
    end
    wait_cycles(AW_HOLD);
    expect_that(env.mem.n_aw == n_aw, "no memory write while AWREADY is low");
    env.mem.aw_ready_pct = 100;
    env.mem.w_ready_pct  = 100;
    wait_all(ops, 1_000_000);
    wait_idle();
    ops.delete();
    evicted = 0;
    posted  = 0;
    foreach (xs[i]) begin
      if (writes_mid[i] > writes_before[i]) evicted++;
      if (strobed_to(block_addr(line_index(xs[i]))) > strobed_mid[i]) posted++;
    end
    $display("posted write stall: %0d of %0d PS blocks written back before the owners replied",
             evicted, nps);
    $display("posted write stall: %0d of %0d PS blocks got a strobed entry write after it", posted,
             nps);
    expect_that(evicted == nps, "the stride evicted every block that holds a PS line");
    expect_that(posted == nps, "every RESOLVE that missed posted a strobed entry write");

    // every PS line was resolved to S, and its entry says so
    for (int i = 0; i < nps; i++) begin
      hn_op op;
      op = mk(AOP_LOAD, owners + (i + 1) % readers, xs[i]);
      env.push(op);
      ops.push_back(op);
    end
    wait_all(ops, 100000);
    foreach (ops[i]) begin
      if (readers > 1)
        expect_op(ops[i], "DATA_S", CS_S, "GETS to a line resolved by a posted write");
    end
    ops.delete();

    // the stride lines too, each read by an agent that does not hold it
    for (int k = 1; k <= STRIDE_BLOCKS + STRIDE_EXTRA; k++) begin
      for (int i = 0; i < nps; i++) begin
        hn_op   op;
        longint blk;
        blk = 64 + longint'(i) + longint'(k) * cfg.sets;
        op  = mk(AOP_LOAD, owners + (i + k + 1) % readers, ln(blk * 16 + k));
        env.push(op);
        ops.push_back(op);
      end
    end
    wait_all(ops, 1_000_000);
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Fill behind a queued write-back
  // ---------------------------------------------------------------------

  // Agent 0 takes a line, so its directory block is dirty. With AWREADY low,
  // a stride through the set evicts the block, whose write-back then waits
  // in the home. Agent 1's GETS of the line misses the block, and its fill
  // must wait for that write: a fill from memory would bring back the entry
  // in I, and agent 1 would get DATA_E instead of agent 0's data.
  task test_fill_behind_writeback();
    cfg.place_carveout(4096);
    bring_up();
    for (int round = 0; round < FILL_ROUNDS; round++) begin
      hn_op op;
      hn_op ops[$];
      line_addr_t x;
      longint blk;
      blk = 80 + longint'(round);
      x   = ln(blk * 16 + 5);
      load(0, x, op);
      expect_op(op, "DATA_E", CS_E, "owner's GETS");

      env.mem.aw_ready_pct = 0;
      env.mem.w_ready_pct  = 0;
      for (int k = 1; k <= FILL_STRIDE; k++) begin
        op = mk(AOP_LOAD, 2, ln((blk + longint'(k) * cfg.sets) * 16 + 1));
        env.push(op);
        ops.push_back(op);
      end
      wait_all(ops, 100000);
      foreach (ops[i]) expect_op(ops[i], "DATA_E", CS_E, "GETS of the stride");

      op = start(AOP_LOAD, 1, x);
      wait_cycles(FILL_HOLD);
      expect_that(!op.done, $sformatf(
                  "block %0d was evicted, so the GETS waits for its write-back", blk));
      env.mem.aw_ready_pct = 100;
      env.mem.w_ready_pct  = 100;
      wait_op(op);
      expect_op(op, "OWNER", CS_S, "GETS whose block fill waited for the write-back");
      wait_idle();
    end
    check_no_error_logged("fills behind write-backs");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------

  // Every agent sends all its misses at once with no limit on requests in
  // flight, and resends a retried request ahead of its new ones. RETRY and
  // CRD_GRANT rates are measured while the trackers are full. No agent may
  // wait longer than GRANT_WAIT_BOUND for a grant while it has a retried
  // request, and the longest time an agent completes nothing is reported.
  // With stated_bound the wait is held to the design's grant bound instead,
  // taken with the longest tracker hold seen at the ports.
  task test_saturation(int ops_per_agent = SAT_OPS, bit stated_bound = 0);
    hn_op ops[$];
    hn_rng r;
    longint last_progress[AGENTS_MAX];
    int done_count[AGENTS_MAX];
    longint wait_since[AGENTS_MAX];
    int grants_seen[AGENTS_MAX];
    longint worst_gap;
    longint worst_wait;
    int worst_agent;
    longint t0;
    int retries0;
    int grants0;
    int retries1;
    int grants1;
    int open;
    int retried_ops;
    r = new(seed * 37 + 21);
    bring_up();
    perf_memory();
    env.time_holds = stated_bound;
    env.max_hold = 0;
    cfg.max_outstanding = 250;
    foreach (env.ag[a]) env.ag[a].resend_first = 1;
    for (int k = 0; k < ops_per_agent; k++) begin
      for (int a = 0; a < cfg.agents; a++) begin
        hn_op op;
        op = mk(r.pct(70) ? AOP_LOAD : AOP_STORE, a, ln(4000 + longint'(a) * ops_per_agent + k));
        op.qos = qos_t'(r.below(QOS_CLASSES));
        op.dword = dword_idx_t'(r.below(8));
        env.push(op);
        ops.push_back(op);
      end
    end

    t0 = env.now;
    for (int a = 0; a < cfg.agents; a++) begin
      last_progress[a] = env.now;
      done_count[a] = 0;
      wait_since[a] = env.now;
      grants_seen[a] = env.ag[a].n_grant;
    end
    worst_gap = 0;
    worst_wait = 0;
    worst_agent = 0;
    retries0 = 0;
    grants0 = 0;
    retries1 = 0;
    grants1 = 0;
    do begin
      int now_done[AGENTS_MAX];
      int open_by [AGENTS_MAX];
      wait_cycles(16);
      if (env.now - t0 >= SAT_WARM && !env.meas_on && env.meas_cycles == 0) begin
        env.start_window();
        retries0 = env.total_retries();
        grants0  = env.total_grants();
      end
      if (env.meas_on && env.meas_cycles >= SAT_WINDOW) begin
        env.meas_on = 0;
        retries1 = env.total_retries();
        grants1 = env.total_grants();
      end
      foreach (now_done[a]) begin
        now_done[a] = 0;
        open_by[a]  = 0;
      end
      open = 0;
      foreach (ops[i]) begin
        if (ops[i].done) now_done[ops[i].agent]++;
        else begin
          open_by[ops[i].agent]++;
          open++;
        end
      end
      for (int a = 0; a < cfg.agents; a++) begin
        if (now_done[a] > done_count[a] || open_by[a] == 0) last_progress[a] = env.now;
        else if (env.now - last_progress[a] > worst_gap) worst_gap = env.now - last_progress[a];
        done_count[a] = now_done[a];
        if (env.ag[a].retried.size() == 0 || env.ag[a].n_grant != grants_seen[a]) begin
          wait_since[a]  = env.now;
          grants_seen[a] = env.ag[a].n_grant;
        end else if (env.now - wait_since[a] > worst_wait) begin
          worst_wait  = env.now - wait_since[a];
          worst_agent = a;
        end
      end
    end while (open > 0 && env.now - t0 < 1_000_000);
    expect_that(open == 0, $sformatf("%0d requests still open", open));
    if (env.meas_on) begin
      env.meas_on = 0;
      retries1 = env.total_retries();
      grants1 = env.total_grants();
    end

    retried_ops = 0;
    foreach (ops[i]) begin
      if (ops[i].retries > 0) retried_ops++;
      expect_that(ops[i].done && !ops[i].error, $sformatf(
                  "agent %0d line %h completed without error", ops[i].agent, ops[i].line));
    end
    $display("METRIC saturation_retry_per_cycle=%0.3f",
             real'(retries1 - retries0) / real'(env.meas_cycles));
    $display("METRIC saturation_grant_per_cycle=%0.3f",
             real'(grants1 - grants0) / real'(env.meas_cycles));
    $display("METRIC saturation_req_per_cycle=%0.3f",
             real'(env.meas_req_hs - env.meas_retries) / real'(env.meas_cycles));
    $display("METRIC saturation_req_handshakes_per_cycle=%0.3f",
             real'(env.meas_req_hs) / real'(env.meas_cycles));
    $display("METRIC saturation_retried_requests=%0d", retried_ops);
    $display("METRIC saturation_longest_grant_wait=%0d", worst_wait);
    $display("METRIC saturation_longest_completion_gap=%0d", worst_gap);
    expect_that(env.meas_retries > 0, "requests were retried in the measurement window");
    expect_that(env.total_grants() == env.total_retries(), $sformatf(
                "%0d grants for %0d retries", env.total_grants(), env.total_retries()));
    if (stated_bound) begin
      int ahead;
      int per_turn;
      longint bound;
      // No atomics: at most 3 x AGENTS grant opportunities past AGE_LIMIT,
      // and every H cycles at least TRACKERS - R trackers free
      ahead = QOS_CLASSES * cfg.agents;
      per_turn = cfg.trackers - (RESV_WB_DEFAULT + RESV_C1_DEFAULT + RESV_C2_DEFAULT);
      bound = AGE_LIMIT_DEFAULT + longint'((ahead + per_turn - 1) / per_turn) * env.max_hold + 1;
      $display("METRIC saturation_longest_tracker_hold=%0d", env.max_hold);
      $display("METRIC saturation_grant_bound=%0d", bound);
      expect_that(worst_wait <= bound, $sformatf(
                  "agent %0d waited %0d cycles for a grant with a request retried, bound %0d",
                  worst_agent,
                  worst_wait,
                  bound
                  ));
    end else begin
      expect_that(worst_wait <= GRANT_WAIT_BOUND, $sformatf(
                  "agent %0d waited %0d cycles for a grant with a request retried, bound %0d",
                  worst_agent,
                  worst_wait,
                  GRANT_WAIT_BOUND
                  ));
    end
    // Nothing is logged, so no granted resend was taken for one without a grant
    check_no_error_logged("saturation");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Read bandwidth with evictions
  // ---------------------------------------------------------------------

  // The warm read-bandwidth traffic with agent caches of EVICT_CACHE_LINES
  // lines, each miss evicting the agent's oldest line: clean lines (EJECT)
  // after loads, dirty lines (PUTX) after stores. Every agent keeps
  // EVICT_SLOTS evictions in flight beside its 4 requests. Reported beside
  // the read-bandwidth figure, with no target.
  task test_read_bw_evict(bit dirty);
    hn_op ops[$];
    hn_rng r;
    int next[$];
    line_addr_t held[AGENTS_MAX][$];
    int usable_blocks;
    int evictions0;
    int fills0;
    longint fill_cycles0;
    string name;
    r = new(seed * 41 + 27);
    name = dirty ? "read_bw_evict_dirty" : "read_bw_evict_clean";
    cfg.place_carveout(1024);
    usable_blocks = 1024 * 15 / 16;
    bring_up();
    perf_memory();
    cfg.max_outstanding = 4;
    cfg.evict_slots = EVICT_SLOTS;
    cfg.cache_cap = 0;

    // directory warm, the lines used for it evicted again
    for (int b = 0; b < usable_blocks; b++) begin
      hn_op op;
      op = mk(AOP_LOAD, b % cfg.agents, ln(longint'(b) * 16));
      env.push(op);
      ops.push_back(op);
    end
    wait_all(ops, 500000);
    ops.delete();
    for (int b = 0; b < usable_blocks; b++) begin
      hn_op op;
      op = mk(AOP_EVICT, b % cfg.agents, ln(longint'(b) * 16));
      env.push(op);
      ops.push_back(op);
    end
    wait_all(ops, 500000);
    wait_idle();
    ops.delete();

    for (int j = 1; j < 16; j++) for (int b = 0; b < usable_blocks; b++) next.push_back(b * 16 + j);
    foreach (next[i]) begin
      hn_op op;
      int   a;
      a = i % cfg.agents;
      op = mk(dirty ? AOP_STORE : AOP_LOAD, a, ln(next[i]));
      op.qos = qos_t'(r.below(QOS_CLASSES));
      op.dword = dword_idx_t'(r.below(8));
      env.push(op);
      ops.push_back(op);
      held[a].push_back(op.line);
      if (held[a].size() > EVICT_CACHE_LINES) begin
        hn_op ev;
        ev = mk(AOP_EVICT, a, held[a].pop_front());
        ev.qos = op.qos;
        env.push(ev);
        ops.push_back(ev);
      end
    end
    wait_cycles(1500);
    evictions0 = count_evictions();
    fills0 = count_fills();
    fill_cycles0 = count_fill_cycles();
    env.start_window();
    wait_cycles(8000);
    env.meas_on = 0;
    $display("METRIC %s=%0.3f", name, real'(env.meas_r_beats) / real'(env.meas_cycles));
    $display("METRIC %s_line_beats=%0.3f", name,
             real'(env.meas_r_data_beats) / real'(env.meas_cycles));
    $display("METRIC %s_req_per_cycle=%0.3f", name,
             real'(env.meas_req_hs - env.meas_retries) / real'(env.meas_cycles));
    $display("METRIC %s_d1_hold=%0.3f", name, real'(env.meas_d1_hold) / real'(env.meas_cycles));
    $display("METRIC %s_d1_hold_write=%0.3f", name,
             real'(env.meas_d1_hold_write) / real'(env.meas_cycles));
    $display("METRIC %s_evictions_per_cycle=%0.3f", name,
             real'(count_evictions() - evictions0) / real'(env.meas_cycles));
    $display("METRIC %s_retries_per_cycle=%0.3f", name,
             real'(env.meas_retries) / real'(env.meas_cycles));
    report_mean(name, "fill_slot_cycles", count_fill_cycles() - fill_cycles0,
                longint'(count_fills() - fills0));
    $display("METRIC %s_putx_timed=%0d", name, env.meas_putx);
    report_mean(name, "putx_req_to_dbid", env.meas_putx_req_dbid, env.meas_putx);
    report_mean(name, "putx_dbid_to_data", env.meas_putx_dbid_data, env.meas_putx);
    report_mean(name, "putx_data_to_aw", env.meas_putx_data_aw, env.meas_putx);
    report_mean(name, "putx_req_to_aw", env.meas_putx_req_aw, env.meas_putx);
    $display("METRIC %s_passes_per_cycle=%0.3f", name,
             real'(env.meas_passes) / real'(env.meas_cycles));
    report_mean(name, "putx_tracker_life", env.meas_putx_live, env.meas_putx_alloc);
    report_mean(name, "lw_ready_wait", env.meas_lw_ready, env.meas_lw_push);
    $display("METRIC %s_lw_per_cycle=%0.3f", name,
             real'(env.meas_lw_push) / real'(env.meas_cycles));
    $display("METRIC %s_lw_fifo_full=%0.3f", name,
             real'(env.meas_lw_blocked) / real'(env.meas_cycles));
    $display("METRIC %s_w_busy=%0.3f", name, real'(env.meas_w_beats) / real'(env.meas_cycles));
    $display("METRIC %s_eject_timed=%0d", name, env.meas_eject);
    report_mean(name, "eject_req_to_wb_ack", env.meas_eject_life, env.meas_eject);
    expect_that(count_evictions() > evictions0, $sformatf("%s: lines were evicted", name));
    expect_that(env.meas_d1_hold * 10 < env.meas_cycles, $sformatf(
                "%s: a pass waits on a D1 hold in %0d of %0d cycles, limit 10%%", name,
                env.meas_d1_hold, env.meas_cycles));
    drain_ops();
    finish_test();
  endtask

  // Mean of a window sum, reported only when something was counted
  function void report_mean(string name, string what, longint sum, longint n);
    if (n > 0) $display("METRIC %s_%s=%0.1f", name, what, real'(sum) / real'(n));
  endfunction

  function int count_fills();
    int n;
    n = 0;
    foreach (env.ag[a]) n += env.ag[a].n_fills;
    return n;
  endfunction

  function longint count_fill_cycles();
    longint n;
    n = 0;
    foreach (env.ag[a]) n += env.ag[a].fill_slot_cycles;
    return n;
  endfunction

  // PUTX and EJECT sent by every agent
  function int count_evictions();
    int n;
    n = 0;
    foreach (env.ag[a]) n += env.ag[a].n_evict;
    return n;
  endfunction

  task run_named(string name);
    case (name)
      "grant_before_retry": test_grant_before_retry();
      "atomic_retry": test_atomic_retry();
      "eject_then_remote_write": test_eject_then_remote_write();
      "park_on_installed_fill": test_park_on_installed_fill();
      "posted_write_stall": test_posted_write_stall();
      "saturation": test_saturation();
      "read_bw_evict_clean": test_read_bw_evict(0);
      "read_bw_evict_dirty": test_read_bw_evict(1);
      "fill_behind_writeback": test_fill_behind_writeback();
      default: ;
    endcase
  endtask
endclass
