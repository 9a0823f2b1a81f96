// Storms of line beats into the data buffer: R and DATA in released
// together, first beats first, so that one bank takes two beats a cycle
class hn_test_storm extends hn_test_base;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"storm_burst", "storm_mix", "storm_evict_dirty"};
  endfunction

  localparam int STORM_MEM_LATENCY = 120;
  localparam int STORM_B_LATENCY = 20;
  localparam int STORM_BLOCKS = 1024;
  // first line of the burst's blocks, and of the mixes' own and shared lines
  localparam longint BURST_BASE = 4096;
  localparam longint MIX_SHARED_BASE = 2000;
  localparam int MIX_SHARED_LINES = 32;
  localparam longint MIX_OWN_BASE = 3000;
  localparam int MIX_OWN_LINES = 40;

  localparam int LINES_PER_BLOCK = 16;

  // Trackers the burst leaves free: the reservations of classes 1 and 2
  localparam int BURST_SPARE_TRACKERS = 2;

  function void clear_bank_counts();
    foreach (env.bank_r_beats[b]) begin
      env.bank_r_beats[b] = 0;
      env.bank_dat_beats[b] = 0;
      env.bank_io_beats[b] = 0;
      env.bank_backlog[b] = 0;
      env.bank_backlog_io[b] = 0;
      env.bank_double_run_now[b] = 0;
      env.bank_offer_run_now[b] = 0;
    end
    env.bank_peak_in = 0;
    env.bank_double_cycles = 0;
    env.bank_double_run = 0;
    env.bank_offer_run = 0;
    env.bank_peak_backlog = 0;
    env.bank_peak_backlog_io = 0;
  endfunction

  // The backlog peak as it rises, so that a run stopped by an assertion
  // still shows how far the storm had got
  bit watch_on;

  task watch_peaks();
    int peak;
    peak = env.bank_peak_backlog;
    while (watch_on) begin
      @(negedge vif.clk);
      if (env.bank_peak_backlog > peak) begin
        peak = env.bank_peak_backlog;
        $display("[%0d] backlog peak %0d: R %0d %0d, DATA in %0d %0d beats, %0d cycles with two",
                 env.now, peak, env.bank_r_beats[0], env.bank_r_beats[1], env.bank_dat_beats[0],
                 env.bank_dat_beats[1], env.bank_double_cycles);
      end
    end
  endtask

  task start_watch();
    watch_on = 1;
    fork
      watch_peaks();
    join_none
  endtask

  function void report_banks(string name);
    for (int b = 0; b < BEATS; b++) begin
      $display("METRIC %s_bank%0d_r_beats=%0d", name, b, env.bank_r_beats[b]);
      $display("METRIC %s_bank%0d_dat_in_beats=%0d", name, b, env.bank_dat_beats[b]);
      $display("METRIC %s_bank%0d_io_beats=%0d", name, b, env.bank_io_beats[b]);
    end
    watch_on = 0;
    $display("METRIC %s_peak_beats_one_bank=%0d", name, env.bank_peak_in);
    $display("METRIC %s_double_cycles=%0d", name, env.bank_double_cycles);
    $display("METRIC %s_longest_double_run=%0d", name, env.bank_double_run);
    $display("METRIC %s_longest_double_offer_run=%0d", name, env.bank_offer_run);
    $display("METRIC %s_peak_backlog=%0d", name, env.bank_peak_backlog);
    $display("METRIC %s_peak_backlog_with_io=%0d", name, env.bank_peak_backlog_io);
  endfunction

  // Every line that no agent holds in M has its last ordered value in memory
  function void check_memory_image(string name);
    int n;
    int bad;
    n   = 0;
    bad = 0;
    foreach (env.chk.golden[l]) begin
      line_addr_t line;
      bit dirty;
      line  = cfg.line_of(l);
      dirty = 0;
      foreach (env.ag[a]) if (env.ag[a].state(line) == CS_M) dirty = 1;
      if (dirty || env.chk.poisoned.exists(l)) continue;
      n++;
      if (env.mem.read_line(line_byte_addr(line)) != env.chk.get(l)) begin
        bad++;
        if (bad <= 8) begin
          env.chk.error($sformatf(
                        "%s: memory holds line %h as\n  %h\n  want %h",
                        name,
                        line,
                        env.mem.read_line(
                            line_byte_addr(line)
                        ),
                        env.chk.get(
                            l
                        )
                        ));
        end
      end
    end
    $display("memory compared on %0d lines, %0d differ", n, bad);
    expect_that(bad == 0, $sformatf("%s: %0d lines differ in memory", name, bad));
  endfunction

  // ---------------------------------------------------------------------
  // Burst: write-backs and reads held, then released in one cycle
  // ---------------------------------------------------------------------

  // Every agent stores to its lines, then evicts them with DATA in held, so
  // that each PUTX has its DBID and its two beats wait at the agent. Reads of
  // lines in I in the same warm blocks then reach memory with R held. In one
  // cycle both are let go, beat 0s first: R and DATA in then each bring a
  // beat for bank 0 in every cycle, as long as there are beats to send.
  task test_storm_burst();
    hn_op stores[$];
    hn_op putx[$];
    hn_op reads[$];
    hn_op checks[$];
    int n_putx;
    int n_reads;
    int usable;
    int lag;
    longint t0;
    cfg.place_carveout(STORM_BLOCKS);
    bring_up();
    env.mem.rd_lat_min = STORM_MEM_LATENCY;
    env.mem.rd_lat_max = STORM_MEM_LATENCY;
    env.mem.b_lat_min = STORM_B_LATENCY;
    env.mem.b_lat_max = STORM_B_LATENCY;
    lag = int'((seed - 1) % 4);
    usable = cfg.trackers - BURST_SPARE_TRACKERS;
    n_putx = usable / 2;
    n_reads = usable - n_putx;
    $display("burst of %0d write-backs and %0d reads over %0d agents", n_putx, n_reads, cfg.agents);

    // dirty lines, one block per agent
    for (int j = 0; j < n_putx; j++) begin
      hn_op op;
      op = mk(AOP_STORE, j % cfg.agents, burst_line(j % cfg.agents, j / cfg.agents));
      op.dword = dword_idx_t'(j % 8);
      op.value = {32'hB0B0_0000 | 32'(j), 32'(seed)};
      env.push(op);
      stores.push_back(op);
    end
    wait_all(stores, 200000);
    wait_idle();
    foreach (stores[i]) begin
      expect_that(stores[i].done && !stores[i].error && stores[i].final_state == CS_M, $sformatf(
                  "store %0d holds its line in M (%s)", i, stores[i].how));
    end

    // write-backs up to their DBIDs, the data kept at the agents
    env.dat_hold = 1;
    for (int j = 0; j < n_putx; j++) begin
      hn_op op;
      op = mk(AOP_EVICT, j % cfg.agents, burst_line(j % cfg.agents, j / cfg.agents));
      env.push(op);
      putx.push_back(op);
    end
    wait_all(putx, 20000);
    foreach (putx[i]) begin
      expect_that(putx[i].done && putx[i].how == "DBID", $sformatf(
                  "write-back %0d got its DBID (%s)", i, putx[i].how));
    end

    // reads of other lines of the same blocks, every one due at memory
    env.mem.r_hold = 1;
    env.mem.r_beat0_first = 1;
    for (int j = 0; j < n_reads; j++) begin
      hn_op op;
      int   a;
      a  = (j + 1) % cfg.agents;
      op = mk(AOP_LOAD, a, burst_line(j % cfg.agents, 8 + j / cfg.agents));
      env.push(op);
      reads.push_back(op);
    end
    t0 = env.now;
    while (!(env.mem.rds.size() == n_reads && env.mem.reads_due() == n_reads) &&
           env.now - t0 < 5000)
      @(posedge vif.clk);
    expect_that(env.mem.rds.size() == n_reads && env.mem.reads_due() == n_reads, $sformatf(
                "%0d of %0d reads due at memory", env.mem.reads_due(), n_reads));
    expect_that(env.total_retries() == 0, $sformatf(
                "no request of the burst was retried (%0d were)", env.total_retries()));
    foreach (env.ag[a]) begin
      int beats;
      beats = 0;
      foreach (env.ag[a].dat_q[k]) if (env.ag[a].dat_q[k].op == DAT_WB_DATA) beats++;
      expect_that(beats == 2 * ((n_putx + cfg.agents - 1 - a) / cfg.agents), $sformatf(
                  "agent %0d holds %0d write-back beats before the release", a, beats));
    end

    // the release, DATA in up to three cycles after R as the seed picks
    @(negedge vif.clk);
    clear_bank_counts();
    start_watch();
    env.dat_beat0_first = 1;
    env.mem.r_hold = 0;
    $display("[%0d] R let go, DATA in %0d cycles later", env.now, lag);
    repeat (lag) @(negedge vif.clk);
    env.dat_hold = 0;
    wait_all(reads, 20000);
    wait_idle();
    report_banks("storm_burst");
    foreach (reads[i]) begin
      expect_that(reads[i].done && !reads[i].error && reads[i].how == "DATA_E", $sformatf(
                  "read %0d answered with DATA_E (%s)", i, reads[i].how));
    end
    // the storm itself, as offered at the ports, which the home may hold
    expect_that(env.bank_peak_in == 2, $sformatf(
                "a bank took an R and a DATA in beat in one cycle (peak %0d)", env.bank_peak_in));
    expect_that(env.bank_offer_run * 2 >= n_putx, $sformatf(
                "the longest run of two beats a cycle offered to one bank, %0d cycles, covers half of the %0d write-backs",
                env.bank_offer_run,
                n_putx
                ));
    env.dat_beat0_first   = 0;
    env.mem.r_beat0_first = 0;

    // the written-back lines as memory now has them, read by other agents
    for (int j = 0; j < n_putx; j++) begin
      hn_op op;
      op = mk(AOP_LOAD, (j + 2) % cfg.agents, burst_line(j % cfg.agents, j / cfg.agents));
      env.push(op);
      checks.push_back(op);
    end
    wait_all(checks, 20000);
    check_memory_image("storm_burst");
    check_no_error_logged("storm_burst");
    finish_test();
  endtask

  // Line k of agent a's block
  function line_addr_t burst_line(int a, int k);
    return ln(BURST_BASE + longint'(a) * LINES_PER_BLOCK + longint'(k));
  endfunction

  // ---------------------------------------------------------------------
  // Mix: random traffic with R and DATA in sent in batches
  // ---------------------------------------------------------------------

  // Stores, evictions of dirty lines, owners answering forwards with data,
  // atomics that recall dirty lines, and partial I/O writes that merge over
  // recalled data, with R and DATA in each held until a batch is ready and
  // then sent first beats first
  task test_storm_mix();
    hn_op  ops[$];
    hn_rng r;
    r = new(seed * 43 + 29);
    cfg.place_carveout(STORM_BLOCKS);
    bring_up();
    cfg.agent_delay_max = 2;
    cfg.a2a_delay_min   = 1;
    cfg.a2a_delay_max   = 4;
    for (int a = 0; a < cfg.agents; a++) cfg.out_delay[a] = r.range(0, 2);
    cfg.max_outstanding = 8;
    cfg.cache_cap = 16;
    env.mem.rd_lat_min = 60;
    env.mem.rd_lat_max = 160;
    env.mem.b_lat_min = 10;
    env.mem.b_lat_max = 40;
    env.mem.r_batch = 16;
    env.mem.r_batch_wait = 150;
    env.dat_batch = 12;
    env.dat_batch_wait = 100;
    clear_bank_counts();
    start_watch();
    gen_ops(r, 250, MIX_SHARED_BASE, MIX_SHARED_LINES, MIX_OWN_BASE, MIX_OWN_LINES, 30,
            '{load: 25, store: 40, ifetch: 5, evict: 25}, ops);
    io_traffic(r, 200, MIX_SHARED_BASE, MIX_SHARED_LINES, 12);
    wait_all(ops, 3_000_000);
    wait_idle();
    report_banks("storm_mix");
    expect_that(env.bank_peak_in == 2, $sformatf(
                "a bank took an R and a DATA in beat in one cycle (peak %0d)", env.bank_peak_in));
    check_memory_image("storm_mix");
    check_no_error_logged("storm_mix");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Dirty-eviction mix with batched R and DATA in
  // ---------------------------------------------------------------------

  localparam int EVICT_LINES_HELD = 4;
  localparam int EVICT_SLOTS_STORM = 2;

  // Stores to lines of warm blocks, each agent evicting its oldest dirty
  // line as it misses, with two evictions in flight beside its four
  // requests, as in the read-bandwidth mix. R and DATA in go in batches.
  task test_storm_evict_dirty();
    hn_op ops[$];
    hn_rng r;
    line_addr_t held[AGENTS_MAX][$];
    int usable_blocks;
    int next[$];
    r = new(seed * 47 + 31);
    cfg.place_carveout(STORM_BLOCKS);
    usable_blocks = STORM_BLOCKS * 15 / 16;
    bring_up();
    env.mem.rd_lat_min = STORM_MEM_LATENCY;
    env.mem.rd_lat_max = STORM_MEM_LATENCY;
    env.mem.b_lat_min = STORM_MEM_LATENCY;
    env.mem.b_lat_max = STORM_MEM_LATENCY;
    cfg.max_outstanding = 4;
    cfg.evict_slots = EVICT_SLOTS_STORM;
    cfg.cache_cap = 0;

    // directory warm, the lines used for it evicted again
    for (int b = 0; b < usable_blocks; b++) begin
      hn_op op;
      op = mk(AOP_LOAD, b % cfg.agents, ln(longint'(b) * LINES_PER_BLOCK));
      env.push(op);
      ops.push_back(op);
    end
    wait_all(ops, 500000);
    ops.delete();
    for (int b = 0; b < usable_blocks; b++) begin
      hn_op op;
      op = mk(AOP_EVICT, b % cfg.agents, ln(longint'(b) * LINES_PER_BLOCK));
      env.push(op);
      ops.push_back(op);
    end
    wait_all(ops, 500000);
    wait_idle();
    ops.delete();

    env.mem.r_batch = 24;
    env.mem.r_batch_wait = 60;
    env.dat_batch = 16;
    env.dat_batch_wait = 40;
    clear_bank_counts();
    start_watch();
    for (int j = 1; j < 5; j++)
      for (int b = 0; b < usable_blocks; b++) next.push_back(b * LINES_PER_BLOCK + j);
    foreach (next[i]) begin
      hn_op op;
      int   a;
      a = i % cfg.agents;
      op = mk(AOP_STORE, a, ln(next[i]));
      op.qos = qos_t'(r.below(QOS_CLASSES));
      op.dword = dword_idx_t'(r.below(8));
      env.push(op);
      ops.push_back(op);
      held[a].push_back(op.line);
      if (held[a].size() > EVICT_LINES_HELD) begin
        hn_op ev;
        ev = mk(AOP_EVICT, a, held[a].pop_front());
        ev.qos = op.qos;
        env.push(ev);
        ops.push_back(ev);
      end
    end
    wait_all(ops, 3_000_000);
    wait_idle();
    report_banks("storm_evict_dirty");
    expect_that(env.bank_peak_in == 2, $sformatf(
                "a bank took an R and a DATA in beat in one cycle (peak %0d)", env.bank_peak_in));
    check_memory_image("storm_evict_dirty");
    check_no_error_logged("storm_evict_dirty");
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "storm_burst": test_storm_burst();
      "storm_mix": test_storm_mix();
      "storm_evict_dirty": test_storm_evict_dirty();
      default: ;
    endcase
  endtask
endclass
