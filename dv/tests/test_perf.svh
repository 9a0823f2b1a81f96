// Throughput and read bandwidth, measured at the ports
class hn_test_perf extends hn_test_base;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"throughput", "throughput_large", "read_bw_warm", "read_bw_cold"};
  endfunction

  localparam real THROUGHPUT_TARGET = 0.4;
  localparam real READ_BW_TARGET = 0.85;
  localparam int PERF_MEM_LATENCY = 120;
  localparam int PERF_B_LATENCY = 120;

  function void perf_memory();
    env.mem.rd_lat_min = PERF_MEM_LATENCY;
    env.mem.rd_lat_max = PERF_MEM_LATENCY;
    env.mem.b_lat_min  = PERF_B_LATENCY;
    env.mem.b_lat_max  = PERF_B_LATENCY;
    $display("memory read latency %0d cycles, write response latency %0d cycles", PERF_MEM_LATENCY,
             PERF_B_LATENCY);
  endfunction

  task measure_window(int warm, int len);
    wait_cycles(warm);
    env.start_window();
    wait_cycles(len);
    env.meas_on = 0;
  endtask

  // Drop what the agents have not started, then let the rest finish
  task drain_ops();
    foreach (env.ag[a]) begin
      foreach (env.ag[a].ops[i]) begin
        env.ag[a].ops[i].done = 1;
        env.ag[a].ops[i].how  = "dropped";
      end
      env.ag[a].ops.delete();
    end
    wait_idle();
  endtask

  // 16 agents, random traffic, 30% of accesses on lines every agent shares
  task run_throughput(int blocks, int own_lines, string name);
    hn_op ops[$];
    hn_rng r;
    real rate;
    real offered;
    r = new(seed * 19 + 9);
    cfg.place_carveout(blocks);
    bring_up();
    perf_memory();
    cfg.max_outstanding = 16;
    cfg.cache_cap = 64;
    gen_ops(r, 2500, 100, 512, 1000, own_lines, 30,
            '{load: 50, store: 25, ifetch: 5, evict: 20}, ops);
    $display("footprint %0d lines", 512 + own_lines * cfg.agents);
    measure_window(2000, 10000);
    rate = real'(env.meas_req_hs - env.meas_retries) / real'(env.meas_cycles);
    offered = real'(env.meas_req_hs) / real'(env.meas_cycles);
    $display("METRIC %s_req_per_cycle=%0.3f", name, rate);
    $display("METRIC %s_req_handshakes_per_cycle=%0.3f", name, offered);
    $display("METRIC %s_retries=%0d", name, env.meas_retries);
    drain_ops();
  endtask

  task test_throughput();
    run_throughput(1024, 600, "throughput");
    expect_that(
        real'(env.meas_req_hs - env.meas_retries) / real'(env.meas_cycles) >= THROUGHPUT_TARGET,
        $sformatf("throughput below %0.2f requests a cycle", THROUGHPUT_TARGET));
    finish_test();
  endtask

  // The same traffic over a footprint four times the directory cache's reach,
  // reported beside the target
  task test_throughput_large();
    run_throughput(4096, 3800, "throughput_large");
    finish_test();
  endtask

  // Line 0 of blocks 0 to blocks - 1, spread over the agents, so that the
  // directory cache holds those blocks
  task read_bw_warm_blocks(int blocks);
    hn_op ops[$];
    for (int b = 0; b < blocks; b++) begin
      hn_op op;
      op = mk(AOP_LOAD, b % cfg.agents, ln(longint'(b) * 16));
      env.push(op);
      ops.push_back(op);
    end
    wait_all(ops, 500000);
    wait_idle();
  endtask

  // Read misses to lines in I, at most 4 requests per agent. Warm: the
  // directory blocks are cached first. Cold: every access is to a block the
  // directory cache has never held. Returns the lines in the order they are
  // to be read.
  task read_bw_setup(bit cold, hn_rng r, ref int next[$]);
    int blocks;
    int usable_blocks;
    blocks = cold ? 16384 : 1024;
    cfg.place_carveout(blocks);
    usable_blocks = blocks * 15 / 16;
    bring_up();
    perf_memory();
    cfg.max_outstanding = 4;
    cfg.cache_cap = 0;

    if (!cold) begin
      read_bw_warm_blocks(usable_blocks);
      for (int j = 1; j < 16; j++)
      for (int b = 0; b < usable_blocks; b++) next.push_back(b * 16 + j);
    end else begin
      for (int b = 0; b < usable_blocks; b++) next.push_back(b * 16 + int'(r.below(16)));
      for (int i = next.size() - 1; i > 0; i--) begin
        int j;
        int t;
        j = int'(r.below(i + 1));
        t = next[i];
        next[i] = next[j];
        next[j] = t;
      end
    end
  endtask

  // The read-bandwidth window over the traffic pushed, its figures and the
  // target, then the rest of the traffic dropped
  task read_bw_measure(string name);
    real bw;
    measure_window(1500, 8000);
    bw = real'(env.meas_r_beats) / real'(env.meas_cycles);
    $display("METRIC %s=%0.3f", name, bw);
    $display("METRIC %s_line_beats=%0.3f", name,
             real'(env.meas_r_data_beats) / real'(env.meas_cycles));
    $display("METRIC %s_req_per_cycle=%0.3f", name,
             real'(env.meas_req_hs - env.meas_retries) / real'(env.meas_cycles));
    $display("METRIC %s_retries=%0d", name, env.meas_retries);
    $display("METRIC %s_d1_hold=%0.3f", name, real'(env.meas_d1_hold) / real'(env.meas_cycles));
    $display("METRIC %s_d1_hold_write=%0.3f", name,
             real'(env.meas_d1_hold_write) / real'(env.meas_cycles));
    expect_that(bw >= READ_BW_TARGET, $sformatf(
                "%s: %0.3f of read-data cycles carry a beat, target %0.2f", name, bw, READ_BW_TARGET
                ));
    drain_ops();
  endtask

  // Loads and stores in all three classes
  task test_read_bw(bit cold);
    hn_rng r;
    int next[$];
    r = new(seed * 23 + 11);
    read_bw_setup(cold, r, next);
    foreach (next[i]) begin
      hn_op op;
      op = mk(r.pct(50) ? AOP_LOAD : AOP_STORE, i % cfg.agents, ln(next[i]));
      op.qos = qos_t'(r.below(QOS_CLASSES));
      env.push(op);
    end
    read_bw_measure(cold ? "read_bw_cold" : "read_bw_warm");
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "throughput": test_throughput();
      "throughput_large": test_throughput_large();
      "read_bw_warm": test_read_bw(0);
      "read_bw_cold": test_read_bw(1);
      default: ;
    endcase
  endtask
endclass
