// Class-0 read bandwidth over warm blocks, walked with every line and in
// random order, with the traffic itself checked
class hn_test_read_bw extends hn_test_read_bw_class;
  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"read_bw_walk_all", "read_bw_warm_random"};
  endfunction

  localparam int BW_AGENTS = 16;
  localparam int BW_IN_FLIGHT = 4;

  // Traffic seen at the falling edge, from the first measured request to
  // the end of the window
  bit watch_on;
  int dir_reads;
  int dir_reads_warm;
  longint first_dir_block;
  int line_reads;
  int line0_reads;
  longint in_flight_sum;
  int most_in_flight[BW_AGENTS];
  int dry_cycles[BW_AGENTS];
  int sent_at_start[BW_AGENTS];
  int sent_in_window[BW_AGENTS];
  longint fwd_at_traffic;
  longint fwd_at_end;
  longint watched_cycles;

  task watch_traffic();
    bit window_seen;
    bit window_over;
    dir_reads = 0;
    dir_reads_warm = 0;
    first_dir_block = -1;
    line_reads = 0;
    line0_reads = 0;
    in_flight_sum = 0;
    watched_cycles = 0;
    foreach (most_in_flight[a]) begin
      most_in_flight[a] = 0;
      dry_cycles[a] = 0;
      sent_in_window[a] = 0;
    end
    fwd_at_traffic = env.n_fwd;
    window_seen = 0;
    window_over = 0;
    while (watch_on) begin
      @(negedge vif.clk);
      if (window_over) continue;

      // window edges
      if (env.meas_on && !window_seen) begin
        window_seen = 1;
        foreach (sent_at_start[a]) sent_at_start[a] = env.ag[a].n_req;
      end
      if (!env.meas_on && window_seen) begin
        window_over = 1;
        fwd_at_end  = env.n_fwd;
        foreach (sent_in_window[a]) sent_in_window[a] = env.ag[a].n_req - sent_at_start[a];
        continue;
      end

      // AR handshakes of the cycle that just ended
      if (env.mem.prev.arvalid && env.mem.prev_o.arready) begin
        axi_addr_t addr;
        addr = env.mem.prev.araddr;
        if (addr >= cfg.dir_base) begin
          longint block;
          block = longint'((addr - cfg.dir_base) >> 6);
          dir_reads++;
          if (block < WALK_BLOCKS) dir_reads_warm++;
          if (first_dir_block < 0) first_dir_block = block;
        end else if (env.meas_on) begin
          line_reads++;
          if ((addr >> 6) % LINES_PER_BLOCK == 0) line0_reads++;
        end
      end

      // requests in flight and waiting at each agent
      if (env.meas_on) begin
        watched_cycles++;
        foreach (most_in_flight[a]) begin
          int n;
          n = env.ag[a].outstanding;
          in_flight_sum += n;
          if (n > most_in_flight[a]) most_in_flight[a] = n;
          if (env.ag[a].ops.size() == 0) dry_cycles[a]++;
        end
      end
    end
  endtask

  // One-class settings of the read-bandwidth tests over warm blocks
  task warm_setup();
    cfg.place_carveout(1024);
    bring_up();
    perf_memory();
    cfg.max_outstanding = BW_IN_FLIGHT;
    cfg.cache_cap = 0;
    read_bw_warm_blocks(WALK_BLOCKS);
    env.mem.interleave = 0;
    foreach (env.ag[a]) env.ag[a].resend_first = 1;
  endtask

  // The warm-up leaves line 0 of every block in E at one agent. Those are
  // evicted so that a later read of line 0 misses like the others, while
  // the directory keeps its blocks.
  task evict_line0();
    hn_op ops[$];
    for (int b = 0; b < WALK_BLOCKS; b++) begin
      hn_op op;
      op = mk(AOP_EVICT, b % cfg.agents, ln(longint'(b) * LINES_PER_BLOCK));
      env.push(op);
      ops.push_back(op);
    end
    wait_all(ops, 500000);
    wait_idle();
    for (int b = 0; b < WALK_BLOCKS; b++) begin
      line_addr_t line;
      line = ln(longint'(b) * LINES_PER_BLOCK);
      expect_that(ops[b].done && !ops[b].error && ops[b].how == "WB_ACK", $sformatf(
                  "line 0 of block %0d evicted clean, answered with %s", b, ops[b].how));
      expect_state(b % cfg.agents, line, CS_I, $sformatf("line 0 of block %0d after its EJECT", b));
      expect_that(hn_model_dir_state(longint'(line)) == int'(DIR_I), $sformatf(
                  "line 0 of block %0d in I at the directory, state %0d",
                  b,
                  hn_model_dir_state(
                      longint'(line)
                  )
                  ));
    end
  endtask

  // The window really held the load: every agent kept its requests in
  // flight with more waiting, each accepted request read its line from
  // memory, and no lookup missed the warm directory or met a cached copy
  function void check_traffic(string name, bit line0_read);
    longint net_requests;
    net_requests = env.meas_req_hs - env.meas_retries;
    $display("METRIC %s_in_flight=%0.2f", name, real'(in_flight_sum) / real'(watched_cycles));
    $display("METRIC %s_requests=%0d", name, net_requests);
    $display("METRIC %s_line_reads=%0d", name, line_reads);
    $display("METRIC %s_line0_reads=%0d", name, line0_reads);
    $display("METRIC %s_dir_reads=%0d", name, dir_reads);
    $display("METRIC %s_forwards=%0d", name, fwd_at_end - fwd_at_traffic);

    expect_that(cfg.agents == BW_AGENTS && cfg.max_outstanding == BW_IN_FLIGHT, $sformatf(
                "%s: %0d agents with %0d requests each, want %0d with %0d",
                name,
                cfg.agents,
                cfg.max_outstanding,
                BW_AGENTS,
                BW_IN_FLIGHT
                ));
    // the watcher and the window may disagree on the edge cycle
    expect_that(
        watched_cycles > 0 && watched_cycles - env.meas_cycles <= 1 &&
                env.meas_cycles - watched_cycles <= 1,
        $sformatf(
        "%s: %0d window cycles watched, %0d measured", name, watched_cycles, env.meas_cycles));
    for (int a = 0; a < BW_AGENTS; a++) begin
      expect_that(most_in_flight[a] == BW_IN_FLIGHT, $sformatf(
                  "%s: agent %0d had at most %0d requests in flight, want %0d",
                  name,
                  a,
                  most_in_flight[a],
                  BW_IN_FLIGHT
                  ));
      expect_that(
          dry_cycles[a] == 0, $sformatf(
          "%s: agent %0d had nothing left to send in %0d window cycles", name, a, dry_cycles[a]));
      expect_that(sent_in_window[a] > 0, $sformatf(
                  "%s: agent %0d sent no request in the window", name, a));
    end

    expect_that(env.meas_r_data_beats > 0 && line_reads > 0, $sformatf(
                "%s: %0d line reads and %0d line beats in the window",
                name,
                line_reads,
                env.meas_r_data_beats
                ));
    expect_that(env.meas_r_beats == env.meas_r_data_beats, $sformatf(
                "%s: %0d read beats in the window, %0d of them line data",
                name,
                env.meas_r_beats,
                env.meas_r_data_beats
                ));
    // a request accepted near either edge of the window may have its line
    // read on the other side, and at most every tracker holds one
    expect_that(
        net_requests - line_reads <= cfg.trackers && line_reads - net_requests <= cfg.trackers,
        $sformatf(
        "%s: %0d requests accepted without RETRY in the window, %0d line reads",
        name,
        net_requests,
        line_reads
        ));
    expect_that(dir_reads == 0, $sformatf(
                "%s: %0d directory reads after the warm-up, %0d of warm blocks, the first of block %0d",
                name,
                dir_reads,
                dir_reads_warm,
                first_dir_block
                ));
    expect_that(fwd_at_end == fwd_at_traffic, $sformatf(
                "%s: %0d forwards, where every read should miss", name, fwd_at_end - fwd_at_traffic
                ));
    if (line0_read)
      expect_that(line0_reads > 0, $sformatf("%s: no line 0 read from memory in the window", name));
  endfunction

  task measure_checked(string name, bit line0_read);
    read_bw_measure(name);
    watch_on = 0;
    check_traffic(name, line0_read);
    finish_test();
  endtask

  // Every agent reads line (a + B) mod 16 of block B, block after block
  task test_read_bw_walk_all();
    warm_setup();
    evict_line0();
    watch_on = 1;
    fork
      watch_traffic();
    join_none
    for (int b = 0; b < WALK_BLOCKS; b++) begin
      for (int a = 0; a < cfg.agents; a++) begin
        hn_op op;
        op = mk(AOP_LOAD, a, ln(longint'(b) * LINES_PER_BLOCK + (a + b) % LINES_PER_BLOCK));
        op.qos = 0;
        env.push(op);
      end
    end
    measure_checked("read_bw_walk_all", 1);
  endtask

  // The lines and agents of read_bw_walk, in a random order
  task test_read_bw_warm_random();
    hn_rng r;
    int agent_of[$];
    longint line_of[$];
    r = new(seed * 31 + 17);
    warm_setup();
    for (int b = 0; b < WALK_BLOCKS; b++) begin
      for (int a = 0; a < cfg.agents; a++) begin
        int line;
        line = (a + b) % LINES_PER_BLOCK;
        if (line == 0) continue;
        agent_of.push_back(a);
        line_of.push_back(longint'(b) * LINES_PER_BLOCK + line);
      end
    end
    for (int i = agent_of.size() - 1; i > 0; i--) begin
      int j;
      int a;
      longint l;
      j = int'(r.below(i + 1));
      a = agent_of[i];
      agent_of[i] = agent_of[j];
      agent_of[j] = a;
      l = line_of[i];
      line_of[i] = line_of[j];
      line_of[j] = l;
    end

    watch_on = 1;
    fork
      watch_traffic();
    join_none
    foreach (agent_of[i]) begin
      hn_op op;
      op = mk(AOP_LOAD, agent_of[i], ln(line_of[i]));
      op.qos = 0;
      env.push(op);
    end
    measure_checked("read_bw_warm_random", 0);
  endtask

  task run_named(string name);
    case (name)
      "read_bw_walk_all": test_read_bw_walk_all();
      "read_bw_warm_random": test_read_bw_warm_random();
      default: ;
    endcase
  endtask
endclass
