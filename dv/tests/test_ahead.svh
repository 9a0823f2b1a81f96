// Requests whose directory block is not cached: the line read that may go
// out while the block is fetched, used or dropped
class hn_test_ahead extends hn_test_errors;

  // Extra cycles on a cold request's line read or block fill
  localparam int HOLD_LONG = 600;
  localparam int HOLD_SHORT = 300;
  localparam int OWNER_LATE = 200;
  localparam int NORMAL_LATENCY = 120;
  localparam int HELD = 1_000_000;

  // Write-back held at memory, and the stride that evicts its block
  localparam int WRITE_HOLD = 1000;
  localparam int STRIDE = 10;

  // Reset with reads in flight
  localparam int RESET_LINES = 24;
  localparam int RESET_SETTLE = 1500;

  // Line reads issued for cold requests that were not served from memory
  int dropped_reads;
  int dropped_cases;
  // Fills of its block during the last run_cold, and whether its line was
  // read before that fill was in
  int last_fills;
  bit last_early;
  // Cold requests served from memory whose line was read during the fill
  int early_reads;
  int early_cases;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"ahead_owner", "ahead_cold_getx_s", "ahead_poison", "ahead_recovery",
                        "ahead_behind_write", "ahead_reset"};
  endfunction

  // ---------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------

  function axi_addr_t fill_addr(line_addr_t x);
    return cfg.dir_base + axi_addr_t'(block_index(x)) * 64;
  endfunction

  function int reads_of(line_addr_t x);
    axi_addr_t a;
    a = line_byte_addr(x);
    return env.mem.n_ar_to.exists(a) ? env.mem.n_ar_to[a] : 0;
  endfunction

  function int fills_of(line_addr_t x);
    return env.mem.n_ar_to.exists(fill_addr(x)) ? env.mem.n_ar_to[fill_addr(x)] : 0;
  endfunction

  function int poisoned_reads_of(line_addr_t x);
    axi_addr_t a;
    a = line_byte_addr(x);
    return env.mem.n_poisoned_ar_to.exists(a) ? env.mem.n_poisoned_ar_to[a] : 0;
  endfunction

  function bit is_line_read(hn_mem_rd r);
    return r.id[AXI_ID_W-1-:2] == 2'b00;
  endfunction

  function void drop_hooks(line_addr_t x);
    axi_addr_t a;
    a = line_byte_addr(x);
    env.mem.poison_beat.delete(a);
    env.mem.poison_beat.delete(a + 32);
    env.mem.rd_err_beat.delete(a);
    env.mem.rd_err_beat.delete(a + 32);
  endfunction

  // Loads of other blocks of blk's set, on line entry of each, until blk's
  // directory block in memory changes, which is its write-back
  task evict_cold(longint blk, int agent, int entry);
    axi_addr_t a0;
    beat_t w0;
    beat_t w1;
    bit ok;
    a0 = cfg.dir_base + axi_addr_t'(blk) * 64;
    w0 = env.mem.read_beat(a0);
    w1 = env.mem.read_beat(a0 + 32);
    ok = 0;
    for (int k = 1; k <= 3 * WAYS && !ok; k++) begin
      hn_op op;
      load(agent, bl(blk + longint'(k) * cfg.sets, entry), op);
      wait_idle();
      ok = env.mem.read_beat(a0) != w0 || env.mem.read_beat(a0 + 32) != w1;
    end
    expect_that(
        ok, $sformatf(
        "directory block %0d written back after loads of %0d blocks of its set", blk, 3 * WAYS));
  endtask

  // Runs op to its end. Once the memory has taken the first read of op's
  // line and the fill of its block, their data is held line_extra and
  // fill_extra cycles longer. With clear_hooks the line's poison and error
  // hooks go once a read of the line is taken, so only that read sees them.
  // Returns the reads of the line issued meanwhile, and expects exactly
  // one fill of its block, so that the request did miss.
  task run_cold(hn_op op, int line_extra, int fill_extra, bit clear_hooks, output int reads);
    axi_addr_t la;
    axi_addr_t fa;
    int r0;
    int f0;
    bit line_held;
    bit fill_held;
    bit fill_in;
    longint t0;
    la = line_byte_addr(op.line);
    fa = fill_addr(op.line);
    r0 = reads_of(op.line);
    f0 = fills_of(op.line);
    line_held = 0;
    fill_held = 0;
    fill_in = 0;
    last_early = 0;
    env.push(op);
    t0 = env.now;
    while (!op.done && env.now - t0 < longint'(cfg.watchdog) + 1000) begin
      @(negedge vif.clk);
      // the fill is in once the memory has taken it and sent its last beat
      if (fill_held && !fill_in) begin
        fill_in = 1;
        foreach (env.mem.rds[i]) if (env.mem.rds[i].addr == fa) fill_in = 0;
      end
      foreach (env.mem.rds[i]) begin
        if (!line_held && env.mem.rds[i].addr == la) begin
          env.mem.rds[i].due += longint'(line_extra);
          line_held  = 1;
          last_early = !fill_in;
        end
        if (!fill_held && env.mem.rds[i].addr == fa) begin
          env.mem.rds[i].due += longint'(fill_extra);
          fill_held = 1;
        end
      end
      if (clear_hooks && reads_of(op.line) != r0) drop_hooks(op.line);
    end
    if (clear_hooks) drop_hooks(op.line);
    wait_op(op);
    reads = reads_of(op.line) - r0;
    last_fills = fills_of(op.line) - f0;
    expect_that(last_fills == 1, $sformatf(
                "%s of line %h: %0d fills of its block, want 1", op.kind.name(), op.line, last_fills
                ));
  endtask

  // The dword that op loaded, from the checker's image
  function logic [63:0] want_dword(hn_op op);
    line_data_t g;
    g = env.chk.get(line_index(op.line));
    return g[int'(op.dword)*64+:64];
  endfunction

  // INV acks of a GETX from req on a line shared by s1 and s2
  function int getx_acks(int req, int s1, int s2);
    int n;
    if (!cfg.coarse()) return (s1 != req) + (s2 != req);
    n = 0;
    for (int a = 0; a < cfg.agents; a++) begin
      if (a != req && (cfg.group_of(a) == cfg.group_of(s1) || cfg.group_of(a) == cfg.group_of(s2)))
        n++;
    end
    return n;
  endfunction

  // A request served from memory that read its line exactly once
  function void note_used(int reads);
    if (reads != 1) return;
    early_cases++;
    if (last_early) early_reads++;
  endfunction

  function void report_early(string name);
    $display("METRIC %s_early_reads=%0d", name, early_reads);
    $display("METRIC %s_early_cases=%0d", name, early_cases);
  endfunction

  function void report_dropped(string name);
    $display("METRIC %s_dropped_reads=%0d", name, dropped_reads);
    $display("METRIC %s_dropped_cases=%0d", name, dropped_cases);
  endfunction

  // ---------------------------------------------------------------------
  // GETS to an owned line whose block was evicted
  // ---------------------------------------------------------------------

  // The owner holds the line in M or E and its block is evicted, so the
  // GETS misses and any read it issues must be dropped: the requester gets
  // the owner's data, memory ends with the owner's line and a later GETS
  // reads the line itself. The line read or the fill is held in some rounds,
  // so the dropped data lands before the decision or after the owner's
  // write-back data, and in one the owner answers late.
  task test_ahead_owner();
    cfg.place_carveout(4096);
    bring_up();
    for (int r = 0; r < 8; r++) begin
      hn_op op;
      line_addr_t x;
      longint blk;
      int owner;
      int req;
      int reader;
      int mode;
      int reads;
      int r0;
      bit dirty;
      dirty = (r % 2 == 0);
      mode = (r / 2) % 4;
      blk = 200 + longint'(r);
      x = bl(blk, 5);
      owner = ag(r);
      req = ag(r + 2);
      reader = ag(r + 3);
      if (dirty) store(owner, x, op);
      else load(owner, x, op);
      expect_op(op, "DATA_E", dirty ? CS_M : CS_E, "owner's request");
      evict_cold(blk, ag(r + 1), 2);

      if (mode == 3) cfg.out_delay[owner] = OWNER_LATE;
      op = mk(AOP_LOAD, req, x);
      run_cold(op, mode == 1 ? HOLD_LONG : (mode == 3 ? HOLD_SHORT : 0), mode == 2 ? HOLD_SHORT : 0,
               0, reads);
      expect_op(op, "OWNER", CS_S, $sformatf("round %0d: cold GETS to a line in P", r));
      expect_that(
          op.result == want_dword(op), $sformatf(
          "round %0d: the requester read %h, the owner held %h", r, op.result, want_dword(op)));
      expect_that(reads <= 1, $sformatf(
                  "round %0d: %0d reads of the line for one forwarded GETS", r, reads));
      dropped_reads += reads;
      dropped_cases++;
      wait_idle();
      cfg.out_delay[owner] = 0;
      expect_state(owner, x, CS_S, "owner after FWD_GETS");
      expect_that(env.mem.read_line(line_byte_addr(x)) == env.chk.get(line_index(x)), $sformatf(
                  "round %0d: memory holds the owner's line", r));

      r0 = reads_of(x);
      load(reader, x, op);
      expect_op(op, "DATA_S", CS_S, $sformatf("round %0d: GETS after the forward", r));
      expect_that(
          reads_of(x) == r0 + 1, $sformatf(
          "round %0d: the later GETS read the line %0d times, want once", r, reads_of(x) - r0));
      wait_idle();
    end
    report_dropped("ahead_owner");
    check_no_error_logged("cold GETS to owned lines");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Cold requests served from memory
  // ---------------------------------------------------------------------

  // GETX to a line in S whose block was evicted (sharers invalidated,
  // memory data used), GET_INSTR and GETS to never-used lines, GET_INSTR to
  // a line in S and an UPGRADE from a sharer, each with the line read or
  // the fill held in some rounds. Every request that takes memory data
  // reads the line exactly once. An UPGRADE answered with UPG_ACK reads
  // nothing, and in the coarse build, where it gets DATA_E, once and only
  // after its fill.
  task test_ahead_cold_getx_s();
    cfg.place_carveout(4096);
    bring_up();
    for (int r = 0; r < 4; r++) begin
      hn_op op;
      line_addr_t x;
      longint blk;
      int s1;
      int s2;
      int req;
      int reads;
      int line_extra;
      int fill_extra;
      string what;
      line_extra = (r == 1) ? HOLD_LONG : (r == 3 ? HOLD_SHORT : 0);
      fill_extra = (r == 2) ? HOLD_SHORT : 0;
      s1 = ag(r);
      s2 = ag(r + 1);
      req = ag(r + 3);

      // GETX on S
      blk = 300 + longint'(r);
      x = bl(blk, 5);
      ifetch(s1, x, op);
      ifetch(s2, x, op);
      evict_cold(blk, ag(r + 2), 2);
      op = mk(AOP_STORE, req, x);
      op.dword = dword_idx_t'(r);
      op.value = 64'hA5A5_0000 + 64'(r);
      run_cold(op, line_extra, fill_extra, 0, reads);
      what = $sformatf("round %0d: cold GETX to a line in S", r);
      expect_op(op, "DATA_E", CS_M, what);
      expect_that(op.acks == getx_acks(req, s1, s2), $sformatf(
                  "%s: %0d acks, want %0d", what, op.acks, getx_acks(req, s1, s2)));
      expect_that(reads == 1, $sformatf("%s: %0d reads of the line, want 1", what, reads));
      note_used(reads);
      expect_state(s1, x, CS_I, what);
      expect_state(s2, x, CS_I, what);
      wait_idle();

      // GET_INSTR and GETS on I
      x  = bl(400 + longint'(r), 6);
      op = mk(AOP_IFETCH, s1, x);
      run_cold(op, line_extra, fill_extra, 0, reads);
      what = $sformatf("round %0d: cold GET_INSTR to a line in I", r);
      expect_op(op, "DATA_S", CS_S, what);
      expect_that(reads == 1, $sformatf("%s: %0d reads of the line, want 1", what, reads));
      note_used(reads);
      wait_idle();
      op = mk(AOP_LOAD, s2, bl(500 + longint'(r), 7));
      run_cold(op, line_extra, fill_extra, 0, reads);
      what = $sformatf("round %0d: cold GETS to a line in I", r);
      expect_op(op, "DATA_E", CS_E, what);
      expect_that(reads == 1, $sformatf("%s: %0d reads of the line, want 1", what, reads));
      note_used(reads);
      wait_idle();

      // GET_INSTR on S, from another group in the coarse build, so that
      // the entry changes and the block is written back when evicted
      evict_cold(400 + longint'(r), ag(r + 2), 2);
      op = mk(AOP_IFETCH, cfg.coarse() ? ag(r + 7) : req, x);
      run_cold(op, line_extra, fill_extra, 0, reads);
      what = $sformatf("round %0d: cold GET_INSTR to a line in S", r);
      expect_op(op, "DATA_S", CS_S, what);
      expect_that(reads == 1, $sformatf("%s: %0d reads of the line, want 1", what, reads));
      note_used(reads);
      wait_idle();

      // UPGRADE from a sharer
      evict_cold(400 + longint'(r), ag(r + 2), 3);
      op = mk(AOP_STORE, s1, x);
      op.dword = dword_idx_t'(r + 1);
      op.value = 64'h5A5A_0000 + 64'(r);
      run_cold(op, line_extra, fill_extra, 0, reads);
      what = $sformatf("round %0d: cold UPGRADE from a sharer", r);
      if (cfg.coarse()) begin
        expect_op(op, "DATA_E", CS_M, what);
        expect_that(reads == 1, $sformatf("%s: %0d reads of the line, want 1", what, reads));
        expect_that(!last_early, $sformatf("%s: the line was read during the fill", what));
      end else begin
        expect_op(op, "UPG_ACK", CS_M, what);
        expect_that(reads == 0, $sformatf("%s: %0d reads of the line, want none", what, reads));
      end
      wait_idle();
    end
    report_early("ahead_cold_getx_s");
    check_no_error_logged("cold requests from memory");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Poisoned line reads
  // ---------------------------------------------------------------------

  // Used: a cold GETS to a line in I whose memory beats are poisoned or
  // answered with an error, and the requester gets DATA_E poisoned. Dropped:
  // the line is owned and its block evicted, and only the next read of the
  // line is poisoned. The requester gets clean owner data, no agent and no
  // memory beat is poisoned afterwards, and the home logs one POISON event
  // for each poisoned read the memory answered, nothing else.
  task test_ahead_poison();
    int n;
    cfg.place_carveout(4096);
    bring_up();
    clear_log();

    for (int r = 0; r < 3; r++) begin
      hn_op op;
      line_addr_t x;
      axi_addr_t a;
      int reads;
      int p0;
      string what;
      x = bl(600 + longint'(r), 4);
      a = line_byte_addr(x);
      case (r)
        0: env.poison_line(x);
        1: env.mem.poison_beat[a+32] = 1;
        default: env.mem.rd_err_beat[a] = 1;
      endcase
      env.chk.poisoned[line_index(x)] = 1;
      mark_counts();
      p0 = poisoned_reads_of(x);
      op = mk(AOP_LOAD, ag(r), x);
      run_cold(op, r == 1 ? HOLD_LONG : 0, r == 2 ? HOLD_SHORT : 0, 0, reads);
      what = $sformatf("round %0d: cold GETS to a poisoned line in I", r);
      expect_op(op, "DATA_E", CS_E, what);
      expect_that(op.poison, $sformatf("%s: DATA_E marked as poisoned", what));
      expect_that(reads == 1, $sformatf("%s: %0d reads of the line, want 1", what, reads));
      note_used(reads);
      wait_idle();
      n = poisoned_reads_of(x) - p0;
      expect_count(ERR_POISON, n, n, what);
      expect_status(bit_of(ERR_POISON), bit_of(ERR_POISON), what);
      clear_log();
    end
    report_early("ahead_poison");

    for (int r = 0; r < 6; r++) begin
      hn_op op;
      line_addr_t x;
      axi_addr_t a;
      longint blk;
      int owner;
      int reads;
      int p0;
      bit dirty;
      string what;
      dirty = (r % 2 == 0);
      blk = 620 + longint'(r);
      x = bl(blk, 4);
      a = line_byte_addr(x);
      owner = ag(r + 1);
      if (dirty) store(owner, x, op);
      else load(owner, x, op);
      evict_cold(blk, ag(r + 2), 2);
      case (r % 3)
        0: begin
          env.mem.poison_beat[a] = 1;
          env.mem.poison_beat[a+32] = 1;
        end
        1: env.mem.poison_beat[a] = 1;
        default: env.mem.rd_err_beat[a+32] = 1;
      endcase
      clear_log();
      mark_counts();
      p0 = poisoned_reads_of(x);
      op = mk(AOP_LOAD, ag(r + 3), x);
      run_cold(op, r < 2 ? HOLD_LONG : 0, (r == 2 || r == 3) ? HOLD_SHORT : 0, 1, reads);
      what = $sformatf("round %0d: cold GETS to a line in P with its next read poisoned", r);
      expect_op(op, "OWNER", CS_S, what);
      expect_that(!op.poison, $sformatf("%s: owner data arrived poisoned", what));
      expect_that(reads <= 1, $sformatf("%s: %0d reads of the line", what, reads));
      dropped_reads += reads;
      dropped_cases++;
      wait_idle();
      expect_that(!env.mem.mem_poison.exists(a) && !env.mem.mem_poison.exists(a + 32), $sformatf(
                  "%s: memory holds the line without poison", what));
      expect_that(env.mem.read_line(a) == env.chk.get(line_index(x)), $sformatf(
                  "%s: memory holds the owner's line", what));
      n = poisoned_reads_of(x) - p0;
      expect_count(ERR_POISON, n, n, what);
      expect_status(n > 0 ? bit_of(ERR_POISON) : 0, bit_of(ERR_POISON), what);
      load(ag(r + 4), x, op);
      expect_op(op, "DATA_S", CS_S, $sformatf("%s: a later GETS", what));
      expect_that(!op.poison, $sformatf("%s: a later GETS got poison", what));
      wait_idle();
    end
    report_dropped("ahead_poison");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Recovery under a cold GETS
  // ---------------------------------------------------------------------

  // The owner holds the line in M (in E in some rounds) and its block comes
  // back from memory with two bits of the entry flipped, so the cold GETS
  // finds the entry uncorrectable. The recovery recalls every agent, the
  // dirty copy reaches memory, and the requester gets DATA_E with the
  // recalled data: a line read issued before the recovery is dropped, and
  // the line is read at most once more.
  task test_ahead_recovery();
    hn_rng r;
    r = new(seed * 59 + 13);
    cfg.place_carveout(4096);
    bring_up();
    hn_model_set_option(HN_OPT_RECOVERY, 1);
    clear_log();
    for (int k = 0; k < 6; k++) begin
      hn_op op;
      line_addr_t x;
      line_data_t g;
      longint blk;
      int owner;
      int reads;
      int b0;
      int b1;
      bit dirty;
      string what;
      dirty = (k % 3 != 2);
      blk = 700 + longint'(k);
      x = bl(blk, 5);
      owner = ag(k);
      if (dirty) store(owner, x, op);
      else load(owner, x, op);
      g = env.chk.get(line_index(x));
      evict_cold(blk, ag(k + 1), 2);
      mark_counts();
      b0 = int'(r.below(ENTRY_CW_W));
      b1 = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
      env.flip_bits(beat_addr(entry_addr(x)), entry_mask(x, b0, b1));
      op = mk(AOP_LOAD, ag(k + 2), x);
      run_cold(op, (k == 1 || k == 4) ? HOLD_LONG : 0, (k == 2 || k == 5) ? HOLD_SHORT : 0, 0,
               reads);
      what = $sformatf("round %0d: cold GETS whose fill has the entry uncorrectable", k);
      expect_op(op, "DATA_E", CS_E, what);
      expect_that(op.result == g[int'(op.dword)*64+:64], $sformatf(
                  "%s: read %h, the owner held %h", what, op.result, g[int'(op.dword)*64+:64]));
      expect_state(owner, x, CS_I, what);
      expect_that(reads >= 1 && reads <= 2, $sformatf(
                  "%s: %0d reads of the line, want 1 or 2", what, reads));
      dropped_reads += reads - 1;
      dropped_cases++;
      wait_idle();
      expect_that(env.mem.read_line(line_byte_addr(x)) == g, $sformatf(
                  "%s: memory holds the owner's line", what));
      expect_count(ERR_UNCORR, 1, 1, what);
      expect_status(bit_of(ERR_UNCORR), bit_of(ERR_UNCORR), what);
      clear_log();
    end
    report_dropped("ahead_recovery");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Cold GETS behind a write-back of its line
  // ---------------------------------------------------------------------

  // The owner's PUTX is served while memory holds back AWREADY and WREADY
  // (only WREADY in odd rounds), so its line write waits in the home. A
  // stride through the set evicts the line's block, and a GETS of the line
  // then misses. No read of the line may go out before that write has
  // reached memory, and the GETS gets DATA_E with the written-back data.
  task test_ahead_behind_write();
    cfg.place_carveout(4096);
    bring_up();
    for (int r = 0; r < 4; r++) begin
      hn_op op;
      hn_op ops[$];
      line_addr_t x;
      line_data_t g;
      longint blk;
      int owner;
      int r0;
      int f0;
      bit w_only;
      string what;
      w_only = (r % 2 == 1);
      blk = 80 + longint'(r);
      x = bl(blk, 5);
      owner = ag(r);
      store(owner, x, op);
      g = env.chk.get(line_index(x));

      env.mem.w_ready_pct = 0;
      if (!w_only) env.mem.aw_ready_pct = 0;
      evict(owner, x, op);
      expect_op(op, "DBID", CS_I, "PUTX whose memory write is held");
      for (int k = 1; k <= STRIDE; k++) begin
        op = mk(AOP_LOAD, ag(r + 2), bl(blk + longint'(k) * cfg.sets, 1));
        env.push(op);
        ops.push_back(op);
      end
      wait_all(ops, 100000);
      foreach (ops[i]) expect_op(ops[i], "DATA_E", CS_E, "GETS of the stride");

      r0 = reads_of(x);
      f0 = fills_of(x);
      op = start(AOP_LOAD, ag(r + 3), x);
      wait_cycles(WRITE_HOLD);
      what = $sformatf("round %0d: cold GETS behind the held write-back", r);
      expect_that(!op.done, $sformatf("%s waits for the write", what));
      expect_that(reads_of(x) == r0, $sformatf(
                  "%s: %0d reads of the line while its write is held", what, reads_of(x) - r0));
      env.mem.aw_ready_pct = 100;
      env.mem.w_ready_pct  = 100;
      wait_op(op);
      expect_op(op, "DATA_E", CS_E, what);
      expect_that(op.result == g[int'(op.dword)*64+:64], $sformatf(
                  "%s: read %h, the write-back held %h", what, op.result, g[int'(op.dword)*64+:64]
                  ));
      expect_that(reads_of(x) == r0 + 1, $sformatf(
                  "%s: %0d reads of the line, want 1", what, reads_of(x) - r0));
      expect_that(fills_of(x) == f0 + 1, $sformatf(
                  "%s: %0d fills of its block, want 1", what, fills_of(x) - f0));
      wait_idle();
    end
    check_no_error_logged("cold GETS behind write-backs");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Reset with reads in flight
  // ---------------------------------------------------------------------

  function int reads_open(bit line);
    int n;
    n = 0;
    foreach (env.mem.rds[i]) if (is_line_read(env.mem.rds[i]) == line) n++;
    return n;
  endfunction

  // Cold GETS to lines in P and in I, then a reset: first with every read
  // held by the memory, then once one line read has returned while others
  // are still out. After the
  // reset and a new bring-up every line is read from memory again, and
  // nothing from before the reset reaches an agent.
  task test_ahead_reset();
    line_data_t mem_lines[lidx_t];
    cfg.place_carveout(4096);
    bring_up();
    for (int round = 0; round < 2; round++) begin
      hn_op ops[$];
      hn_op op;
      longint base;
      int lines;
      int r0[RESET_LINES];
      base  = 900 + longint'(round) * 64;
      lines = RESET_LINES;

      // owners on the even lines, then a stride evicts every block
      for (int i = 0; i < lines; i += 2) begin
        op = mk(i % 4 == 0 ? AOP_STORE : AOP_LOAD, ag(i), bl(base + longint'(i), 5));
        env.push(op);
        ops.push_back(op);
      end
      wait_all(ops, 100000);
      ops.delete();
      for (int k = 1; k <= STRIDE; k++) begin
        for (int i = 0; i < lines; i += 2) begin
          op = mk(AOP_LOAD, ag(i + 1), bl(base + longint'(i) + longint'(k) * cfg.sets, 1));
          env.push(op);
          ops.push_back(op);
        end
      end
      wait_all(ops, 400000);
      wait_idle();
      ops.delete();

      if (round == 0) begin
        env.mem.rd_lat_min = HELD;
        env.mem.rd_lat_max = HELD;
      end
      for (int i = 0; i < lines; i++) begin
        r0[i] = reads_of(bl(base + longint'(i), 5));
        op = mk(AOP_LOAD, ag(i + 2), bl(base + longint'(i), 5));
        env.push(op);
        ops.push_back(op);
      end
      if (round == 0) begin
        wait_cycles(RESET_SETTLE);
      end else begin
        // until one line read has returned while others are still out
        longint t0;
        int issued;
        t0 = env.now;
        do begin
          @(negedge vif.clk);
          issued = 0;
          for (int i = 0; i < lines; i++) issued += reads_of(bl(base + longint'(i), 5)) - r0[i];
        end while (!(issued > reads_open(
            1
        ) && reads_open(
            1
        ) > 0) && env.now - t0 < RESET_SETTLE);
        expect_that(issued > reads_open(1) && reads_open(1) > 0, $sformatf(
                    "a line read returned with %0d of %0d still out", reads_open(1), issued));
      end
      $display("reset round %0d with %0d line reads and %0d block reads in flight", round,
               reads_open(1), reads_open(0));
      $display("METRIC ahead_reset_round%0d_line_reads=%0d", round, reads_open(1));
      env.mem.rd_lat_min = NORMAL_LATENCY;
      env.mem.rd_lat_max = NORMAL_LATENCY;

      @(negedge vif.clk);
      env.rst_hold = 8;
      wait_cycles(2);
      env.mem.lines(mem_lines);
      env.chk.resync(mem_lines);
      repeat (6) @(negedge vif.clk);
      program_home();
      sweep_and_enable();
      ops.delete();

      // every line from memory again
      for (int i = 0; i < lines; i++) begin
        op = mk(AOP_LOAD, ag(i + 3), bl(base + longint'(i), 5));
        env.push(op);
        ops.push_back(op);
      end
      wait_all(ops, 100000);
      foreach (ops[i]) begin
        expect_op(ops[i], "DATA_E", CS_E, $sformatf("round %0d: GETS after the reset", round));
        expect_that(ops[i].result == want_dword(ops[i]), $sformatf(
                    "round %0d: line %h read %h after the reset, memory held %h",
                    round,
                    ops[i].line,
                    ops[i].result,
                    want_dword(
                        ops[i]
                    )
                    ));
      end
      wait_idle();
    end
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "ahead_owner": test_ahead_owner();
      "ahead_cold_getx_s": test_ahead_cold_getx_s();
      "ahead_poison": test_ahead_poison();
      "ahead_recovery": test_ahead_recovery();
      "ahead_behind_write": test_ahead_behind_write();
      "ahead_reset": test_ahead_reset();
      default: ;
    endcase
  endtask
endclass
