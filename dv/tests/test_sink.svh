// DATA in and R draining while every outbound channel and the I/O slave's
// R and B are held
class hn_test_sink extends hn_test_storm;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"sink_held", "sink_held_io_r"};
  endfunction

  localparam int SINK_BLOCKS = 1024;
  localparam longint SINK_BASE = 8192;
  localparam int SINK_SPARE_TRACKERS = 4;
  // Lines of an agent's block: dirty ones from 0, cold ones from 8
  localparam int COLD_LINE = 8;

  // Cycles the setup waits for its messages to settle, and the cycles the
  // holds last after DATA in and R are let go
  localparam int SETTLE_QUIET = 400;
  localparam int HELD_CYCLES = 3000;
  localparam int IO_READ_SETTLE = 600;

  // Bound on a run of cycles in which a DATA in or R beat waits with its
  // ready low, while no I/O write beat arrives. The head of a full bank
  // queue waits behind the write in the write stage and one memory or DATA
  // in write. Each waits at most three cycles for the merges in flight,
  // the pop then reaches the count and the hold register in two more, and
  // every I/O or atomic read asked of the bank adds at most three.
  localparam int HOLD_WRITES_AHEAD = 2;
  localparam int HOLD_WRITE_WAIT = 3;
  localparam int HOLD_REGISTER_CYCLES = 2;
  localparam int HOLD_PER_READ = 3;
  // With the I/O slave's R held, the read engine stops once its R queue
  // and the read in flight fill its four entries. With R open, each I/O
  // read asks each bank at most once.
  localparam int IO_READS_HELD = 4;

  function line_addr_t sink_line(int a, int k);
    return ln(SINK_BASE + longint'(a) * LINES_PER_BLOCK + longint'(k));
  endfunction

  function int dat_beats_queued();
    int n;
    n = 0;
    foreach (env.ag[a]) n += env.ag[a].dat_q.size();
    return n;
  endfunction

  // Until the agents' DATA queues and memory's due reads stop changing
  task settle_setup(int bound);
    longint t0;
    int quiet;
    int beats;
    int due;
    t0 = env.now;
    quiet = 0;
    beats = -1;
    due = -1;
    while (quiet < SETTLE_QUIET && env.now - t0 < bound) begin
      @(posedge vif.clk);
      if (dat_beats_queued() == beats && env.mem.reads_due() == due && env.io.w_q.size() == 0)
        quiet++;
      else quiet = 0;
      beats = dat_beats_queued();
      due   = env.mem.reads_due();
    end
    expect_that(quiet >= SETTLE_QUIET, $sformatf("setup settled within %0d cycles", bound));
  endtask

  function void hold_outbound(bit on, bit io_open);
    int pct;
    pct = on ? 0 : 100;
    cfg.fwd_ready_pct = pct;
    cfg.rsp_out_ready_pct = pct;
    cfg.dat_out_ready_pct = pct;
    env.out_crd_hold = on;
    env.mem.ar_ready_pct = pct;
    env.mem.aw_ready_pct = pct;
    env.mem.w_ready_pct = pct;
    env.io.r_ready_pct = io_open ? 100 : pct;
    env.io.b_ready_pct = io_open ? 100 : pct;
  endfunction

  // ---------------------------------------------------------------------
  // Every outbound channel held while DATA in and R storm bank 0
  // ---------------------------------------------------------------------

  // Owners store to lines of their own blocks. With DATA in held, some
  // evict their lines, partial I/O writes recall others, and atomics
  // recall more. Reads of cold lines of the same warm blocks (agent loads,
  // I/O reads and atomics) wait at memory with R held. Then FWD, RSP out,
  // DATA out (ready and credits), AR, AW, W and the I/O slave's R and B are
  // held, and DATA in and R are let go, first beats first. Every beat
  // queued at the agents and every due read must be taken while the holds
  // last, and each run of cycles with a beat waiting on a low ready must
  // end within the bound above. Then the holds end and everything completes.
  // With io_open the I/O slave's R and B stay open in the storm, and more
  // I/O reads, all of beat 0, wait in the I/O slave with their data in, so
  // that the read engine asks bank 0 for a beat every second cycle while
  // the recall data merges there.
  task test_sink_held(bit io_open, string name);
    hn_op ops[$];
    hn_op dirty[$];
    hn_io_op io_ops[$];
    hn_rng r;
    int usable;
    int n_wb;
    int n_io_wr;
    int n_amo;
    int n_io_rd;
    int n_rd;
    int n_dirty;
    int n_cold;
    int reads_want;
    int beats_before;
    int bound;
    longint fwd0;
    longint rsp0;
    longint dat0;
    longint aw0;
    longint t0;
    longint drained_dat;
    longint drained_r;
    longint drained_buf;
    r = new(seed * 53 + 37);
    cfg.place_carveout(SINK_BLOCKS);
    bring_up();
    env.mem.rd_lat_min = STORM_MEM_LATENCY;
    env.mem.rd_lat_max = STORM_MEM_LATENCY;
    env.mem.b_lat_min = STORM_B_LATENCY;
    env.mem.b_lat_max = STORM_B_LATENCY;

    usable = cfg.trackers - SINK_SPARE_TRACKERS;
    n_io_wr = (usable / 8 > 1) ? usable / 8 : 1;
    n_io_rd = (usable / 8 > 2) ? usable / 8 : 2;
    if (io_open) n_io_rd = (usable / 2 < IO_TRK_CAP - n_io_wr) ? usable / 2 : IO_TRK_CAP - n_io_wr;
    n_amo = usable / 16;
    if (n_amo < 1) n_amo = 1;
    if (n_amo > AMO_CAP / 2) n_amo = AMO_CAP / 2;
    n_wb = (usable - n_io_wr - n_io_rd - 2 * n_amo) / 2;
    n_rd = usable - n_io_wr - n_io_rd - 2 * n_amo - n_wb;
    n_dirty = n_wb + n_io_wr + n_amo;
    n_cold = n_rd + n_io_rd + n_amo;
    reads_want = io_open ? n_cold - n_io_rd : n_cold;
    $display("%0d write-backs, %0d I/O writes and %0d atomics over dirty lines", n_wb, n_io_wr,
             n_amo);
    $display("%0d loads, %0d I/O reads and %0d atomics over cold lines", n_rd, n_io_rd, n_amo);

    // dirty lines, owner j % agents
    for (int j = 0; j < n_dirty; j++) begin
      hn_op op;
      op = mk(AOP_STORE, j % cfg.agents, sink_line(j % cfg.agents, j / cfg.agents));
      op.dword = dword_idx_t'(r.below(8));
      op.value = r.next();
      env.push(op);
      dirty.push_back(op);
    end
    wait_all(dirty, 200000);
    wait_idle();
    foreach (dirty[i]) begin
      expect_that(dirty[i].done && !dirty[i].error && dirty[i].final_state == CS_M, $sformatf(
                  "store %0d holds its line in M (%s)", i, dirty[i].how));
    end

    // With the I/O R open in the storm, its reads take their lines from
    // memory first. The read engine then fills its R queue, held here, and
    // waits with the rest of the reads done, to ask bank 0 for them as soon
    // as R opens.
    if (io_open) begin
      env.io.r_ready_pct = 0;
      for (int j = 0; j < n_io_rd; j++) begin
        hn_io_op rd;
        rd = new();
        rd.id = j % (1 << IO_ID_W);
        rd.beats = 1;
        rd.addr = {sink_line(j % cfg.agents, COLD_LINE + (n_cold + j) / cfg.agents), 6'd0};
        env.io.push(rd);
        io_ops.push_back(rd);
      end
      t0 = env.now;
      while (env.now - t0 < IO_READ_SETTLE) @(negedge vif.clk);
      expect_that(env.mem.rds.size() == 0, $sformatf(
                  "the I/O reads' lines came from memory (%0d reads left)", env.mem.rds.size()));
    end

    // data that needs DATA in, kept at the agents
    env.dat_hold = 1;
    env.mem.r_hold = 1;
    env.mem.r_beat0_first = 1;
    for (int j = 0; j < n_dirty; j++) begin
      int owner;
      line_addr_t line;
      owner = j % cfg.agents;
      line  = sink_line(owner, j / cfg.agents);
      if (j < n_wb) begin
        hn_op op;
        op = mk(AOP_EVICT, owner, line);
        env.push(op);
        ops.push_back(op);
      end else if (j < n_wb + n_io_wr) begin
        hn_io_op w;
        w = new();
        w.write = 1;
        w.id = j % (1 << IO_ID_W);
        w.beats = 2;
        w.addr = {line, 6'd0};
        w.wdata = {r.next(), r.next(), r.next(), r.next(), r.next(), r.next(), r.next(), r.next()};
        // a few bytes of each beat, so the owner's data merges over them
        w.wstrb = {
          STRB_W'(r.next()) & STRB_W'(32'h0F0F_00F0), STRB_W'(r.next()) & STRB_W'(32'h00F0_0F0F)
        };
        env.io.push(w);
        io_ops.push_back(w);
      end else begin
        hn_op op;
        op = mk(AOP_ATOMIC, (owner + 1) % cfg.agents, line);
        op.amo = AMO_ADD;
        op.dword = dword_idx_t'(r.below(8));
        op.value = 64'(r.below(1000)) + 1;
        env.push(op);
        ops.push_back(op);
      end
    end

    // reads of cold lines of the same blocks, all of them due at memory
    for (int j = 0; j < n_cold; j++) begin
      int a;
      line_addr_t line;
      a = j % cfg.agents;
      line = sink_line(a, COLD_LINE + j / cfg.agents);
      if (j < n_rd) begin
        hn_op op;
        op = mk(AOP_LOAD, (a + 1) % cfg.agents, line);
        env.push(op);
        ops.push_back(op);
      end else if (j < n_rd + n_io_rd) begin
        hn_io_op rd;
        if (io_open) continue;
        rd = new();
        rd.id = j % (1 << IO_ID_W);
        // one-beat reads of beat 0 as often as two-beat ones
        rd.beats = (j % 2 == 0) ? 1 : 2;
        rd.addr = {line, 6'd0};
        env.io.push(rd);
        io_ops.push_back(rd);
      end else begin
        hn_op op;
        op = mk(AOP_ATOMIC, (a + 2) % cfg.agents, line);
        op.amo = AMO_ADD;
        op.dword = dword_idx_t'(r.below(4));
        op.value = 64'(r.below(1000)) + 1;
        env.push(op);
        ops.push_back(op);
      end
    end
    settle_setup(20000);
    expect_that(env.mem.reads_due() == reads_want, $sformatf(
                "%0d of %0d reads due at memory", env.mem.reads_due(), reads_want));
    beats_before = dat_beats_queued();
    expect_that(beats_before >= 2 * n_wb, $sformatf(
                "%0d DATA in beats wait at the agents, at least the %0d of the write-backs",
                beats_before,
                2 * n_wb
                ));

    // every outbound channel held, then DATA in and R let go
    hold_outbound(1, io_open);
    repeat (4) @(negedge vif.clk);
    fwd0 = env.n_fwd;
    rsp0 = env.n_rsp_out;
    dat0 = env.n_dat_out;
    aw0  = env.mem.n_aw;
    env.clear_sink_watch();
    env.sink_watch = 1;
    env.dat_beat0_first = 1;
    env.dat_hold = 0;
    env.mem.r_hold = 0;
    t0 = env.now;
    drained_dat = -1;
    drained_r = -1;
    drained_buf = -1;
    $display("[%0d] DATA in and R let go with every outbound channel held, %0d beats queued",
             env.now, beats_before);
    while (env.now - t0 < HELD_CYCLES) begin
      @(negedge vif.clk);
      if (drained_dat < 0 && dat_beats_queued() == 0) drained_dat = env.now - t0;
      if (drained_r < 0 && env.mem.rds.size() == 0) drained_r = env.now - t0;
      if (drained_dat >= 0 && drained_r >= 0 && drained_buf < 0 && !env.sink_dbuf_pending)
        drained_buf = env.now - t0;
    end
    env.sink_watch = 0;
    $display("METRIC %s_dat_in_beats=%0d", name, beats_before);
    $display("METRIC %s_dat_in_drained_cycles=%0d", name, drained_dat);
    $display("METRIC %s_r_drained_cycles=%0d", name, drained_r);
    $display("METRIC %s_buffer_drained_cycles=%0d", name, drained_buf);
    $display("METRIC %s_dat_in_wait_cycles=%0d", name, env.sink_dat_cycles);
    $display("METRIC %s_dat_in_longest_wait=%0d", name, env.sink_dat_max);
    $display("METRIC %s_r_wait_cycles=%0d", name, env.sink_r_cycles);
    $display("METRIC %s_r_longest_wait=%0d", name, env.sink_r_max);
    for (int b = 0; b < BEATS; b++) begin
      $display("METRIC %s_bank%0d_merge_port_waits=%0d", name, b, env.sink_merge_wait[b]);
      $display("METRIC %s_bank%0d_slot_reads=%0d", name, b, env.sink_slot_reads[b]);
    end

    // what the holds allowed, and what the home did under them
    expect_that(
        env.n_fwd == fwd0 && env.n_rsp_out == rsp0 && env.n_dat_out == dat0 && env.mem.n_aw == aw0,
        "no outbound handshake while the channels were held");
    expect_that(drained_dat >= 0, $sformatf(
                "every DATA in beat taken under the holds (%0d left)", dat_beats_queued()));
    expect_that(drained_r >= 0, $sformatf(
                "every due read returned under the holds (%0d left)", env.mem.rds.size()));
    expect_that(drained_buf >= 0 && !env.sink_dbuf_pending,
                "the data buffer wrote every beat it took under the holds");
    if (io_open) begin
      expect_that(env.sink_dat_cycles + env.sink_r_cycles > 0, $sformatf(
                  "DATA in or R was held at least once (%0d and %0d cycles)",
                  env.sink_dat_cycles,
                  env.sink_r_cycles
                  ));
      expect_that(env.sink_slot_reads[0] >= n_io_rd - IO_READS_HELD, $sformatf(
                  "the I/O reads left after the held R queue read bank 0 in the storm (%0d reads)",
                  env.sink_slot_reads[0]
                  ));
    end else begin
      expect_that(env.sink_dat_cycles > 0 && env.sink_r_cycles > 0, $sformatf(
                  "DATA in and R were each held at least once (%0d and %0d cycles)",
                  env.sink_dat_cycles,
                  env.sink_r_cycles
                  ));
    end
    bound = HOLD_WRITES_AHEAD * HOLD_WRITE_WAIT + HOLD_REGISTER_CYCLES +
        HOLD_PER_READ * ((io_open ? n_io_rd : IO_READS_HELD) + 2 * n_amo);
    $display("METRIC %s_wait_bound=%0d", name, bound);
    expect_that(env.sink_dat_max <= bound, $sformatf(
                "the longest DATA in wait, %0d cycles, is within %0d", env.sink_dat_max, bound));
    expect_that(env.sink_r_max <= bound, $sformatf(
                "the longest R wait, %0d cycles, is within %0d", env.sink_r_max, bound));

    // the holds end and everything completes
    hold_outbound(0, io_open);
    env.dat_beat0_first   = 0;
    env.mem.r_beat0_first = 0;
    wait_all(ops, 50000);
    t0 = env.now;
    foreach (io_ops[i]) begin
      while (!io_ops[i].done && env.now - t0 < 50000) @(posedge vif.clk);
      expect_that(
          io_ops[i].done && io_ops[i].resp == AXI_RESP_OKAY, $sformatf(
          "I/O %s %h completed with OKAY", io_ops[i].write ? "write" : "read", io_ops[i].addr));
    end
    wait_idle();
    foreach (ops[i]) begin
      if (ops[i].kind == AOP_LOAD) begin
        expect_that(ops[i].done && !ops[i].error && ops[i].how == "DATA_E", $sformatf(
                    "load %0d answered with DATA_E (%s)", i, ops[i].how));
      end else if (ops[i].kind == AOP_ATOMIC) begin
        expect_that(ops[i].done && !ops[i].error && ops[i].how == "ATOMIC_RESULT", $sformatf(
                    "atomic %0d answered with ATOMIC_RESULT (%s)", i, ops[i].how));
      end else begin
        expect_that(ops[i].done && !ops[i].error, $sformatf(
                    "write-back %0d completed (%s)", i, ops[i].how));
      end
    end
    check_memory_image(name);
    check_no_error_logged(name);
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "sink_held": test_sink_held(0, name);
      "sink_held_io_r": test_sink_held(1, name);
      default: ;
    endcase
  endtask
endclass
