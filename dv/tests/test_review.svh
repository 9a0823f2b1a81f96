// Cases from the review of the read ahead on a directory miss and of the
// set-aware pass scheduler
class hn_test_review extends hn_test_ahead;

  // Lookup swept against the install of a fill, as in park_on_installed_fill
  localparam int RACE_FIRST = -16;
  localparam int RACE_LAST = 12;
  localparam int RACE_COVER_FIRST = -8;
  localparam int RACE_COVER_LAST = 8;
  localparam int RACE_ALL_FIRST = -4;
  localparam int RACE_ALL_LAST = 6;
  localparam int RACE_LEAD = 40;
  localparam int RACE_SETUP = 4000;
  localparam int RACE_BOUND = 6000;
  // Extra cycles on a line read that a dropped read ahead may still have
  // out, and the loads that reuse trackers meanwhile
  localparam int TAIL_HOLD = 1500;
  localparam int TAIL_LOADS = 128;

  // Eviction that crosses the forward of a cold request
  localparam int CROSS_HOLD = 300;

  // I/O write behind or beside a cold read
  localparam int IO_HOLD = 3000;
  localparam int IO_READ_HOLD = 400;

  // Same-line bursts and the hot set
  localparam int BURST_ROUNDS = 6;
  localparam int BURST_BG_BLOCKS = 8;
  localparam int HOT_WAVES = 12;
  localparam int HOT_PER_AGENT = 3;
  // A warm GETS is one pass, a line read and a send. Its pass reaches D0
  // within (8 × TRACKERS + 4) × (S_D0 + 1) cycles with S_D0 = 26 without
  // ECC errors, and the read and the send take at most 1,000 more here.
  localparam int HOT_S_D0 = 26;
  localparam int HOT_TAIL = 1000;

  localparam logic [1:0] RESP_DECERR = 2'b11;

  int race_reads;
  int race_rounds;
  int decerr_reads;
  int io_early_reads;
  int recovery_reads;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"review_ahead_owner_race", "review_ahead_evict_cross",
                        "review_ahead_error", "review_ahead_io_write", "review_ahead_io_chained",
                        "review_ahead_decerr", "review_ahead_neighbour_recovery",
                        "review_chain_burst", "review_hot_set_wait", "review_victim_after_hit"};
  endfunction

  // ---------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------

  function hn_mem_rd open_read(axi_addr_t a);
    foreach (env.mem.rds[i]) if (env.mem.rds[i].addr == a) return env.mem.rds[i];
    return null;
  endfunction

  function bit is_open(hn_mem_rd r);
    foreach (env.mem.rds[i]) if (env.mem.rds[i] == r) return 1;
    return 0;
  endfunction

  // Loads of lines that nothing else uses, from every agent but two, so
  // that trackers are taken and freed while a test waits
  function void tail_loads(longint base, int skip0, int skip1, ref hn_op ops[$]);
    int n;
    n = 0;
    for (int k = 0; n < TAIL_LOADS && k < 4 * TAIL_LOADS; k++) begin
      hn_op op;
      int   a;
      a = ag(k);
      if (cfg.agents > 2 && (a == skip0 || a == skip1)) continue;
      op = mk(AOP_LOAD, a, bl(base + longint'(n / 8), n % 8 + 8));
      env.push(op);
      ops.push_back(op);
      n++;
    end
  endfunction

  task hold_ready(bit aw, bit w);
    env.mem.aw_ready_pct = aw ? 0 : 100;
    env.mem.w_ready_pct  = w ? 0 : 100;
  endtask

  // A stride of loads through blk's set, which evicts blk from the
  // directory cache
  task stride(longint blk, int agent, int entry);
    hn_op ops[$];
    for (int k = 1; k <= STRIDE; k++) begin
      hn_op op;
      op = mk(AOP_LOAD, agent, bl(blk + longint'(k) * cfg.sets, entry));
      env.push(op);
      ops.push_back(op);
    end
    wait_all(ops, 100000);
    foreach (ops[i]) expect_op(ops[i], "DATA_E", CS_E, "GETS of the stride");
  endtask

  function hn_io_op io_write(line_addr_t x, int id, bit full, hn_rng r);
    hn_io_op w;
    w = new();
    w.write = 1;
    w.id = id;
    w.beats = 2;
    w.addr = {x, 6'd0};
    w.wdata = {r.next(), r.next(), r.next(), r.next(), r.next(), r.next(), r.next(), r.next()};
    w.wstrb = full ? '1 : line_strb_t'(r.next() & 64'h00FF_F000_0FF0_000F) | line_strb_t'(4'hF);
    return w;
  endfunction

  task wait_io(hn_io_op w, int bound, string what);
    longint t0;
    t0 = env.now;
    while (!w.done && env.now - t0 < bound) @(negedge vif.clk);
    expect_that(w.done, $sformatf("%s: I/O write answered within %0d cycles", what, bound));
  endtask

  // ---------------------------------------------------------------------
  // Lookup of an owned line next to the install of its block
  // ---------------------------------------------------------------------

  // A GETS to a line in I fetches a cold block, and a GETS to a line of
  // the same block that another agent holds in M or E reaches the home
  // from 16 cycles before to 12 after the fill's last beat. Its pass may
  // see the way pending and the install in D3's re-check. Any line read it
  // issues must be dropped: the requester gets the owner's data, memory
  // ends with the owner's line, and the tracker serves nobody else until
  // the read is in. The owner answers late in half the rounds, so that a
  // read let into the slot after its discard lands before the owner's
  // beats. In the other half the line read is held and other loads reuse
  // trackers meanwhile. Every mix of owner state and reply runs at each
  // offset near the install.
  task test_review_ahead_owner_race();
    bit seen[int];
    int offsets[$];
    int modes[$];
    // every mode near the install, one mode elsewhere
    for (int d = RACE_FIRST; d <= RACE_LAST; d++) begin
      for (int m = 0; m < 4; m++) begin
        if ((d >= RACE_ALL_FIRST && d <= RACE_ALL_LAST) || m == (d - RACE_FIRST + int'(seed)) % 4)
        begin
          offsets.push_back(d);
          modes.push_back(m);
        end
      end
    end
    cfg.place_carveout(4096);
    bring_up();
    foreach (offsets[k]) begin
      hn_op o1;
      hn_op o2;
      hn_op op;
      hn_op tail[$];
      hn_mem_rd fill;
      hn_mem_rd line_rd;
      line_addr_t xi;
      line_addr_t xo;
      longint blk;
      longint t0;
      longint t_release;
      longint t_push;
      longint t_hs;
      longint t_last;
      int d;
      int owner;
      int first;
      int req;
      int reader;
      int r0;
      int f0;
      int reads;
      bit dirty;
      bit late;
      bit pushed;
      bit released;
      string what;
      d = offsets[k];
      blk = 1100 + longint'(k);
      xi = bl(blk, 1);
      xo = bl(blk, 2);
      owner = ag(k);
      first = ag(k + 1);
      req = ag(k + 2);
      reader = ag(k + 3);
      dirty = (modes[k] % 2 == 0);
      late = (modes[k] < 2);
      what = $sformatf("offset %0d, owner in %s, reply %s", d, dirty ? "M" : "E",
                       late ? "late" : "prompt");

      if (dirty) store(owner, xo, op);
      else load(owner, xo, op);
      expect_op(op, "DATA_E", dirty ? CS_M : CS_E, "owner's request");
      // a new entry each time the rounds wrap around the sets, so that the
      // evicting agent never hits a line of an earlier round's stride
      evict_cold(blk, ag(k + 4), 3 + k / cfg.sets);
      r0   = reads_of(xo);
      f0   = fills_of(xi);

      o1   = start(AOP_LOAD, first, xi);
      fill = null;
      t0   = env.now;
      while (fill == null && env.now - t0 < RACE_SETUP) begin
        @(negedge vif.clk);
        fill = open_read(fill_addr(xi));
      end
      expect_that(fill != null, $sformatf("%s: block %0d is fetched", what, blk));
      if (fill == null) continue;
      fill.due = env.now + HELD;
      wait_cycles(RACE_LEAD);

      if (late) cfg.out_delay[owner] = OWNER_LATE;
      o2 = mk(AOP_LOAD, req, xo);
      t_release = env.now + RACE_LEAD;
      t_push = t_release + d;
      pushed = 0;
      released = 0;
      t_hs = -1;
      t_last = -1;
      t0 = env.now;
      while ((t_hs < 0 || t_last < 0) && env.now - t0 < RACE_SETUP) begin
        @(negedge vif.clk);
        if (!pushed && env.now >= t_push) begin
          env.push(o2);
          pushed = 1;
        end
        if (!released && env.now >= t_release) begin
          fill.due = env.now;
          released = 1;
        end
        if (pushed && t_hs < 0 && env.ag[req].ops.size() == 0 && env.ag[req].req_q.size() == 0)
          t_hs = env.now;
        if (released && t_last < 0 && !is_open(fill)) t_last = env.now;
      end
      expect_that(t_hs >= 0 && t_last >= 0, $sformatf("%s: REQ and fill both seen", what));
      seen[int'(t_hs-t_last)] = 1;

      // a line read still out is held, and trackers are reused meanwhile
      line_rd = null;
      t0 = env.now;
      while ((!o1.done || !o2.done) && env.now - t0 < RACE_BOUND) begin
        @(negedge vif.clk);
        if (!late && line_rd == null) begin
          line_rd = open_read(line_byte_addr(xo));
          if (line_rd != null) begin
            line_rd.due += longint'(TAIL_HOLD);
            tail_loads(2400 + longint'(k) * 16, owner, req, tail);
          end
        end
      end
      wait_op(o1);
      wait_op(o2);
      expect_op(o1, "DATA_E", CS_E, $sformatf("%s: GETS that fetched the block", what));
      expect_op(o2, "OWNER", CS_S, $sformatf("%s: GETS of the owned line", what));
      expect_that(o2.result == want_dword(o2), $sformatf(
                  "%s: the requester read %h, the owner held %h", what, o2.result, want_dword(o2)));
      reads = reads_of(xo) - r0;
      expect_that(reads <= 1, $sformatf("%s: %0d reads of the owned line", what, reads));
      expect_that(fills_of(xi) - f0 == 1, $sformatf(
                  "%s: %0d fills of the block, want 1", what, fills_of(xi) - f0));
      race_reads += reads;
      race_rounds++;
      wait_all(tail, 100000);
      wait_idle();
      cfg.out_delay[owner] = 0;
      expect_state(owner, xo, CS_S, what);
      expect_that(env.mem.read_line(line_byte_addr(xo)) == env.chk.get(line_index(xo)), $sformatf(
                  "%s: memory holds the owner's line", what));
      r0 = reads_of(xo);
      load(reader, xo, op);
      expect_op(op, "DATA_S", CS_S, $sformatf("%s: a later GETS", what));
      expect_that(reads_of(xo) == r0 + 1, $sformatf(
                  "%s: the later GETS read the line %0d times", what, reads_of(xo) - r0));
      $display("owner race: offset %0d, REQ %0d cycles after the last fill beat, %0d line reads",
               d, t_hs - t_last, reads);
      wait_idle();
    end
    for (int k = RACE_COVER_FIRST; k <= RACE_COVER_LAST; k++) begin
      expect_that(seen.exists(k), $sformatf("offset %0d between fill and REQ was reached", k));
    end
    $display("METRIC review_race_rounds=%0d", race_rounds);
    $display("METRIC review_race_dropped_reads=%0d", race_reads);
    check_no_error_logged("owned lines next to a fill install");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Eviction crossing the forward of a cold request
  // ---------------------------------------------------------------------

  // The owner holds the line in M (PUTX) or E (EJECT), and its block is
  // evicted. A cold GETS (GETX in later rounds) is sent, and as soon as its
  // block fetch is out the owner evicts the line, so the forward finds the
  // owner evicting. A line read of the request is held, so that the
  // eviction waits behind the request. The owner answers the forward at
  // once, crossing the discard of the line read ahead. The requester gets
  // the owner's line, a GETS's RESOLVE writes dirty data to memory, the
  // eviction gets WB_ACK, and nothing is logged.
  task test_review_ahead_evict_cross();
    cfg.place_carveout(4096);
    bring_up();
    for (int r = 0; r < 8; r++) begin
      hn_op op;
      hn_op ev;
      hn_mem_rd line_rd;
      line_addr_t x;
      longint blk;
      longint t0;
      int owner;
      int req;
      int r0;
      int f0;
      int reads;
      bit dirty;
      bit getx;
      bit seen_fill;
      string what;
      dirty = (r % 2 == 0);
      getx = (r >= 4);
      blk = 1200 + longint'(r);
      x = bl(blk, 5);
      owner = ag(r);
      req = ag(r + 1);
      what = $sformatf(
          "round %0d: cold %s crossing the owner's %s",
          r,
          getx ? "GETX" : "GETS",
          dirty ? "PUTX" : "EJECT"
      );
      if (dirty) store(owner, x, op);
      else load(owner, x, op);
      evict_cold(blk, ag(r + 3), 2);
      r0 = reads_of(x);
      f0 = fills_of(x);

      op = mk(getx ? AOP_STORE : AOP_LOAD, req, x);
      op.dword = dword_idx_t'(r);
      op.value = 64'hC7055_0000 + 64'(r);
      env.push(op);
      ev = null;
      line_rd = null;
      seen_fill = 0;
      t0 = env.now;
      while (!op.done && env.now - t0 < longint'(cfg.watchdog)) begin
        @(negedge vif.clk);
        if (line_rd == null) begin
          line_rd = open_read(line_byte_addr(x));
          if (line_rd != null) line_rd.due += longint'(CROSS_HOLD);
        end
        if (!seen_fill && open_read(fill_addr(x)) != null) seen_fill = 1;
        if (ev == null && seen_fill) begin
          ev = mk(AOP_EVICT, owner, x);
          env.push(ev);
        end
      end
      wait_op(op);
      expect_that(ev != null, $sformatf("%s: the block was fetched", what));
      if (ev != null) wait_op(ev);
      wait_idle();
      if (getx) begin
        expect_op(op, dirty ? "OWNER_DIRTY" : "OWNER", CS_M, what);
      end else begin
        expect_op(op, "OWNER", CS_S, what);
        expect_that(op.result == want_dword(op), $sformatf(
                    "%s: the requester read %h, the owner held %h", what, op.result, want_dword(op)
                    ));
        expect_that(env.mem.read_line(line_byte_addr(x)) == env.chk.get(line_index(x)), $sformatf(
                    "%s: memory holds the owner's line", what));
      end
      if (ev != null) begin
        expect_that(ev.done && ev.how == "WB_ACK", $sformatf(
                    "%s: the eviction answered with %s, want WB_ACK", what, ev.how));
      end
      expect_state(owner, x, CS_I, what);
      reads = reads_of(x) - r0;
      expect_that(reads <= 1, $sformatf("%s: %0d reads of the line", what, reads));
      expect_that(fills_of(x) - f0 == 1, $sformatf(
                  "%s: %0d fills of its block", what, fills_of(x) - f0));
      dropped_reads += reads;
      dropped_cases++;
      load(ag(r + 2), x, op);
      expect_that(op.done && !op.error, $sformatf("%s: a later GETS", what));
      wait_idle();
    end
    report_dropped("review_evict_cross");
    check_no_error_logged("evictions crossing cold requests");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // The owner's own request on a cold line
  // ---------------------------------------------------------------------

  // The owner sends GETS, GET_INSTR, GETX and UPGRADE for the line it holds,
  // each after its block was evicted, and in every second round the line's
  // next memory read is poisoned. Each request gets ERROR and is logged as
  // one PROTOCOL event, any line read is dropped with one POISON event if
  // it was poisoned, the owner keeps the line, and another agent then gets
  // the owner's data without poison.
  task test_review_ahead_error();
    req_op_e kinds[4];
    kinds = '{REQ_GETS, REQ_GET_INSTR, REQ_GETX, REQ_UPGRADE};
    cfg.place_carveout(4096);
    bring_up();
    clear_log();
    for (int r = 0; r < 8; r++) begin
      hn_op op;
      line_addr_t x;
      axi_addr_t a;
      longint blk;
      int owner;
      int reads;
      int p0;
      int n;
      bit dirty;
      bit poisoned;
      req_op_e kind;
      string what;
      kind = kinds[r%4];
      poisoned = (r / 4 == 1);
      dirty = (r % 2 == 0);
      blk = 1300 + longint'(r);
      x = bl(blk, 6);
      a = line_byte_addr(x);
      owner = ag(r);
      what = $sformatf(
          "round %0d: the owner's %s to its cold line%s",
          r,
          kind.name(),
          poisoned ? ", line read poisoned" : ""
      );
      if (dirty) store(owner, x, op);
      else load(owner, x, op);
      evict_cold(blk, ag(r + 1), 2);
      if (poisoned) begin
        env.mem.poison_beat[a] = 1;
        env.mem.poison_beat[a+32] = 1;
      end
      clear_log();
      mark_counts();
      p0 = poisoned_reads_of(x);
      op = mk(AOP_RAW, owner, x);
      op.raw_op = kind;
      run_cold(op, 0, 0, 1, reads);
      expect_that(op.done && op.error, $sformatf("%s: answered with %s, want ERROR", what, op.how));
      expect_state(owner, x, dirty ? CS_M : CS_E, what);
      if (kind == REQ_UPGRADE)
        expect_that(reads == 0, $sformatf("%s: %0d reads of the line, want none", what, reads));
      else expect_that(reads <= 1, $sformatf("%s: %0d reads of the line", what, reads));
      dropped_reads += reads;
      dropped_cases++;
      wait_idle();
      n = poisoned_reads_of(x) - p0;
      expect_count(ERR_PROTOCOL, 1, 1, what);
      expect_count(ERR_POISON, n, n, what);
      expect_status(bit_of(ERR_PROTOCOL) | (n > 0 ? bit_of(ERR_POISON) : 0), bit_of(ERR_PROTOCOL
                    ) | bit_of(ERR_POISON), what);
      clear_log();

      load(ag(r + 1), x, op);
      expect_op(op, "OWNER", CS_S, $sformatf("%s: another agent's GETS", what));
      expect_that(!op.poison, $sformatf("%s: owner data arrived poisoned", what));
      expect_that(op.result == want_dword(op), $sformatf(
                  "%s: another agent read %h, the owner held %h", what, op.result, want_dword(op)));
      wait_idle();
      expect_that(!env.mem.mem_poison.exists(a) && !env.mem.mem_poison.exists(a + 32), $sformatf(
                  "%s: memory holds the line without poison", what));
      expect_that(env.mem.read_line(a) == env.chk.get(line_index(x)), $sformatf(
                  "%s: memory holds the owner's line", what));
      check_no_error_logged(what);
    end
    report_dropped("review_error");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Cold read behind a held I/O write
  // ---------------------------------------------------------------------

  // An agent holds the line in M, and an I/O write of the whole line (a
  // partial write in rounds 2 and 3) recalls it while the memory holds
  // WREADY low (AWREADY too in even rounds), so the line write waits in the
  // home. A stride evicts the block, and a cold GETS of the line must not
  // read the line before the write has reached memory. It then gets DATA_E
  // with the written line.
  task test_review_ahead_io_write();
    hn_rng rng;
    rng = new(seed * 31 + 7);
    cfg.place_carveout(4096);
    bring_up();
    for (int r = 0; r < 4; r++) begin
      hn_op op;
      hn_io_op w;
      line_addr_t x;
      longint blk;
      int r0;
      int f0;
      bit full;
      bit w_only;
      string what;
      full = (r < 2);
      w_only = (r % 2 == 1);
      blk = 1400 + longint'(r);
      x = bl(blk, 5);
      what = $sformatf("round %0d: cold GETS behind a held %s I/O write", r,
                       full ? "full" : "partial");
      store(ag(r), x, op);
      expect_op(op, "DATA_E", CS_M, "agent's store before the I/O write");

      hold_ready(!w_only, 1);
      w = io_write(x, r, full, rng);
      env.io.push(w);
      wait_io(w, IO_HOLD, what);
      expect_state(ag(r), x, CS_I, what);
      stride(blk, ag(r + 2), 1);

      r0 = reads_of(x);
      f0 = fills_of(x);
      op = start(AOP_LOAD, ag(r + 3), x);
      wait_cycles(WRITE_HOLD);
      expect_that(!op.done, $sformatf("%s waits for the write", what));
      expect_that(reads_of(x) == r0, $sformatf(
                  "%s: %0d reads of the line while its write is held", what, reads_of(x) - r0));
      hold_ready(0, 0);
      wait_op(op);
      wait_idle();
      expect_op(op, "DATA_E", CS_E, what);
      expect_that(op.result == want_dword(op), $sformatf(
                  "%s: read %h, the I/O write left %h", what, op.result, want_dword(op)));
      expect_that(reads_of(x) == r0 + 1, $sformatf(
                  "%s: %0d reads of the line, want 1", what, reads_of(x) - r0));
      expect_that(fills_of(x) == f0 + 1, $sformatf(
                  "%s: %0d fills of its block, want 1", what, fills_of(x) - f0));
      expect_that(env.mem.read_line(line_byte_addr(x)) == env.chk.get(line_index(x)), $sformatf(
                  "%s: memory holds the written line", what));
    end
    check_no_error_logged("cold GETS behind I/O writes");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // I/O write chained behind a cold read
  // ---------------------------------------------------------------------

  // A cold GETS to a line in I reads its line ahead. Once that read is out
  // (or, with no read ahead, once the fetch is out), an I/O write of the
  // whole line (partial in odd rounds) arrives and waits behind the GETS.
  // The line read is held in rounds 0 and 1, the fetch in rounds 2 and 3.
  // The GETS gets the line as it was, the I/O write then recalls it, and
  // memory ends with the write merged over the old line. The line is read
  // once in all, because nobody holds it dirty when the write comes.
  task test_review_ahead_io_chained();
    hn_rng rng;
    rng = new(seed * 37 + 11);
    cfg.place_carveout(4096);
    bring_up();
    for (int r = 0; r < 4; r++) begin
      hn_op op;
      hn_io_op w;
      hn_mem_rd line_rd;
      hn_mem_rd fill;
      line_addr_t x;
      longint blk;
      longint t0;
      int req;
      int r0;
      int f0;
      bit full;
      bit hold_line;
      string what;
      full = (r % 2 == 0);
      hold_line = (r < 2);
      blk = 1500 + longint'(r);
      x = bl(blk, 7);
      req = ag(r + 1);
      what = $sformatf("round %0d: %s I/O write behind a cold GETS", r, full ? "full" : "partial");
      // another line of the block in E, so that the evicted block is written
      load(ag(r + 2), bl(blk, 9), op);
      evict_cold(blk, ag(r + 3), 2);
      r0 = reads_of(x);
      f0 = fills_of(x);

      op = mk(AOP_LOAD, req, x);
      env.push(op);
      w = null;
      line_rd = null;
      fill = null;
      t0 = env.now;
      while (!op.done && env.now - t0 < longint'(cfg.watchdog)) begin
        @(negedge vif.clk);
        if (fill == null) begin
          fill = open_read(fill_addr(x));
          if (fill != null && !hold_line) fill.due += longint'(IO_READ_HOLD);
        end
        if (line_rd == null) begin
          line_rd = open_read(line_byte_addr(x));
          if (line_rd != null && (fill == null || is_open(fill))) io_early_reads++;
          if (line_rd != null && hold_line) line_rd.due += longint'(IO_READ_HOLD);
        end
        if (w == null && (line_rd != null || fill != null)) begin
          w = io_write(x, r, full, rng);
          env.io.push(w);
        end
      end
      wait_op(op);
      expect_op(op, "DATA_E", CS_E, what);
      expect_that(w != null, $sformatf("%s: the block was fetched", what));
      if (w != null) wait_io(w, cfg.watchdog, what);
      wait_idle();
      expect_state(req, x, CS_I, what);
      expect_that(reads_of(x) == r0 + 1, $sformatf(
                  "%s: %0d reads of the line, want 1", what, reads_of(x) - r0));
      expect_that(fills_of(x) == f0 + 1, $sformatf(
                  "%s: %0d fills of its block, want 1", what, fills_of(x) - f0));
      expect_that(env.mem.read_line(line_byte_addr(x)) == env.chk.get(line_index(x)), $sformatf(
                  "%s: memory holds the written line", what));
      load(ag(r + 3), x, op);
      expect_op(op, "DATA_E", CS_E, $sformatf("%s: a later GETS", what));
      wait_idle();
    end
    $display("METRIC review_io_chained_early_reads=%0d", io_early_reads);
    check_no_error_logged("I/O writes behind cold GETS");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // DECERR on a line read ahead
  // ---------------------------------------------------------------------

  // Like ahead_poison, with the memory answering the line's first read
  // with DECERR. Used on a line in I, DATA_E is poisoned. Dropped on a line
  // in P, the requester gets the owner's clean data and memory stays clean.
  // Each answer counts one POISON event.
  task test_review_ahead_decerr();
    cfg.place_carveout(4096);
    bring_up();
    clear_log();
    for (int r = 0; r < 6; r++) begin
      hn_op op;
      hn_mem_rd rd;
      line_addr_t x;
      axi_addr_t a;
      longint blk;
      longint t0;
      int owner;
      int r0;
      int f0;
      int errs;
      bit owned;
      bit dirty;
      string what;
      owned = (r >= 2);
      dirty = (r % 2 == 0);
      blk = 1550 + longint'(r);
      x = bl(blk, 4);
      a = line_byte_addr(x);
      owner = ag(r + 1);
      what = $sformatf("round %0d: DECERR on the line read of a cold GETS to a line in %s", r,
                       owned ? "P" : "I");
      if (owned) begin
        if (dirty) store(owner, x, op);
        else load(owner, x, op);
        evict_cold(blk, ag(r + 2), 2);
      end else begin
        load(ag(r + 2), bl(blk, 9), op);
        evict_cold(blk, ag(r + 2), 2);
        env.chk.poisoned[line_index(x)] = 1;
      end
      clear_log();
      mark_counts();
      r0   = reads_of(x);
      f0   = fills_of(x);
      errs = 0;
      rd   = null;
      op   = mk(AOP_LOAD, ag(r + 3), x);
      env.push(op);
      t0 = env.now;
      while (!op.done && env.now - t0 < longint'(cfg.watchdog)) begin
        @(negedge vif.clk);
        if (rd == null) begin
          rd = open_read(a);
          if (rd != null) begin
            rd.resp = RESP_DECERR;
            errs++;
          end
        end
      end
      wait_op(op);
      wait_idle();
      expect_that(fills_of(x) - f0 == 1, $sformatf(
                  "%s: %0d fills of its block", what, fills_of(x) - f0));
      if (owned) begin
        expect_op(op, "OWNER", CS_S, what);
        expect_that(!op.poison, $sformatf("%s: owner data arrived poisoned", what));
        expect_that(reads_of(x) - r0 <= 1, $sformatf(
                    "%s: %0d reads of the line", what, reads_of(x) - r0));
        expect_that(!env.mem.mem_poison.exists(a) && !env.mem.mem_poison.exists(a + 32), $sformatf(
                    "%s: memory holds the line without poison", what));
        expect_that(env.mem.read_line(a) == env.chk.get(line_index(x)), $sformatf(
                    "%s: memory holds the owner's line", what));
      end else begin
        expect_op(op, "DATA_E", CS_E, what);
        expect_that(op.poison, $sformatf("%s: DATA_E marked as poisoned", what));
        expect_that(reads_of(x) - r0 == 1, $sformatf(
                    "%s: %0d reads of the line, want 1", what, reads_of(x) - r0));
      end
      decerr_reads += errs;
      expect_count(ERR_POISON, errs, errs, what);
      expect_status(errs > 0 ? bit_of(ERR_POISON) : 0, bit_of(ERR_POISON), what);
      clear_log();
      if (owned) begin
        load(ag(r + 4), x, op);
        expect_op(op, "DATA_S", CS_S, $sformatf("%s: a later GETS", what));
        expect_that(!op.poison, $sformatf("%s: a later GETS got poison", what));
        wait_idle();
      end
    end
    $display("METRIC review_decerr_reads=%0d", decerr_reads);
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Parked lookup beside a neighbour's uncorrectable entry
  // ---------------------------------------------------------------------

  // Lines a and b share a word of a cold block, and a is held in M (E in
  // odd rounds) by its owner. The fill brings a's entry with two bits
  // flipped. A GETS of b fetches the block, and a GETS of a follows 20
  // cycles later, so it parks on the pending way and may read its line
  // ahead. Whichever pass reads the word first finds a's entry
  // uncorrectable, and a's request runs the recovery: one UNCORR event,
  // the owner's line in memory, DATA_E with it, at most two reads of a.
  // The fill is held in rounds 2 and 3 so that a's line is in first.
  task test_review_ahead_neighbour_recovery();
    hn_rng rng;
    rng = new(seed * 61 + 17);
    cfg.place_carveout(4096);
    bring_up();
    hn_model_set_option(HN_OPT_RECOVERY, 1);
    clear_log();
    for (int k = 0; k < 4; k++) begin
      hn_op op;
      hn_op oa;
      hn_op ob;
      hn_mem_rd fill;
      line_addr_t xa;
      line_addr_t xb;
      line_data_t g;
      longint blk;
      longint t0;
      int owner;
      int ra;
      int rb;
      int b0;
      int b1;
      bit dirty;
      string what;
      dirty = (k % 2 == 0);
      blk = 1600 + longint'(k);
      xa = bl(blk, 4);
      xb = bl(blk, 5);
      owner = ag(k);
      what = $sformatf("round %0d: GETS parked beside a neighbour's uncorrectable entry", k);
      if (dirty) store(owner, xa, op);
      else load(owner, xa, op);
      g = env.chk.get(line_index(xa));
      evict_cold(blk, ag(k + 1), 2);
      mark_counts();
      b0 = int'(rng.below(ENTRY_CW_W));
      b1 = (b0 + 1 + int'(rng.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
      env.flip_bits(beat_addr(entry_addr(xa)), entry_mask(xa, b0, b1));
      ra   = reads_of(xa);
      rb   = reads_of(xb);

      ob   = start(AOP_LOAD, ag(k + 2), xb);
      fill = null;
      t0   = env.now;
      while (fill == null && env.now - t0 < RACE_SETUP) begin
        @(negedge vif.clk);
        fill = open_read(fill_addr(xb));
      end
      expect_that(fill != null, $sformatf("%s: the block is fetched", what));
      if (fill != null && k >= 2) fill.due += longint'(HOLD_SHORT);
      wait_cycles(20);
      oa = start(AOP_LOAD, ag(k + 3), xa);
      wait_op(ob);
      wait_op(oa);
      wait_idle();
      expect_op(ob, "DATA_E", CS_E, $sformatf("%s: GETS of the neighbour", what));
      expect_op(oa, "DATA_E", CS_E, what);
      expect_that(oa.result == g[int'(oa.dword)*64+:64], $sformatf(
                  "%s: read %h, the owner held %h", what, oa.result, g[int'(oa.dword)*64+:64]));
      expect_state(owner, xa, CS_I, what);
      expect_that(reads_of(xa) - ra >= 1 && reads_of(xa) - ra <= 2, $sformatf(
                  "%s: %0d reads of the line, want 1 or 2", what, reads_of(xa) - ra));
      recovery_reads += reads_of(xa) - ra;
      expect_that(reads_of(xb) - rb == 1, $sformatf(
                  "%s: %0d reads of the neighbour, want 1", what, reads_of(xb) - rb));
      expect_that(env.mem.read_line(line_byte_addr(xa)) == g, $sformatf(
                  "%s: memory holds the owner's line", what));
      expect_count(ERR_UNCORR, 1, 1, what);
      expect_status(bit_of(ERR_UNCORR), bit_of(ERR_UNCORR), what);
      clear_log();
    end
    $display("METRIC review_neighbour_recovery_reads=%0d", recovery_reads);
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Same-line bursts beside other traffic
  // ---------------------------------------------------------------------

  // Every agent sends a GETX and then a GETS to one warm line in the same
  // cycle, so the requests reach the home in consecutive cycles and chain
  // in allocation order. Meanwhile loads and stores run on warm blocks of
  // the line's own set (even rounds) or of other sets (odd rounds), so the
  // pass scheduler has other passes to offer. Two trackers active on the
  // line at once would give two agents E or M, or a forward to an agent
  // that no longer owns it, which the checkers and the model catch.
  task test_review_chain_burst();
    hn_rng rng;
    rng = new(seed * 43 + 5);
    cfg.place_carveout(4096);
    bring_up();
    for (int r = 0; r < BURST_ROUNDS; r++) begin
      hn_op ops[$];
      hn_op op;
      line_addr_t x;
      longint blk;
      bit same_set;
      same_set = (r % 2 == 0);
      blk = 1700 + longint'(r);
      x = bl(blk, 3);
      // warm the line's block and the background blocks
      load(ag(r), bl(blk, 15), op);
      for (int j = 1; j <= BURST_BG_BLOCKS; j++) begin
        longint b;
        b  = same_set ? blk + longint'(j) * cfg.sets : blk + longint'(j) * 8;
        op = mk(AOP_LOAD, ag(j), bl(b, 15));
        env.push(op);
        ops.push_back(op);
      end
      wait_all(ops, 100000);
      wait_idle();
      ops.delete();

      // background first, then the burst in the same cycle
      for (int j = 0; j < 4 * cfg.agents; j++) begin
        longint b;
        int e;
        b = 1 + longint'(rng.below(BURST_BG_BLOCKS));
        b = same_set ? blk + b * cfg.sets : blk + b * 8;
        e = int'(rng.below(14));
        op = mk(rng.pct(50) ? AOP_STORE : AOP_LOAD, ag(j), bl(b, e));
        op.dword = dword_idx_t'(rng.below(8));
        env.push(op);
        ops.push_back(op);
      end
      wait_cycles(int'(rng.below(24)));
      @(negedge vif.clk);
      for (int a = 0; a < cfg.agents; a++) begin
        op = mk(AOP_STORE, a, x);
        op.dword = dword_idx_t'(a % 8);
        op.value = {32'(r), 32'(a)};
        env.push(op);
        ops.push_back(op);
      end
      for (int a = 0; a < cfg.agents; a++) begin
        op = mk(AOP_LOAD, (a + 1) % cfg.agents, x);
        env.push(op);
        ops.push_back(op);
      end
      wait_all(ops, 400000);
      foreach (ops[i]) begin
        expect_that(ops[i].done && !ops[i].error, $sformatf(
                    "round %0d: agent %0d %s line %h completed without error",
                    r,
                    ops[i].agent,
                    ops[i].kind.name(),
                    ops[i].line
                    ));
      end
      wait_idle();
      load(ag(r + 5), x, op);
      expect_that(op.done && !op.error, $sformatf("round %0d: a GETS after the burst", r));
      wait_idle();
    end
    check_no_error_logged("same-line bursts");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // One hot set beside many others
  // ---------------------------------------------------------------------

  // Half the agents load lines of 8 warm blocks of one set in random order
  // (every pass to one set, as in read_bw_walk), the other half load lines
  // of warm blocks spread over other sets, in waves of HOT_PER_AGENT
  // requests an agent. Every request must complete within the pass offer
  // bound with D0's refusals, plus the read and the send. The longest
  // wait of either half is printed.
  task test_review_hot_set_wait();
    hn_rng rng;
    longint hot_max;
    longint cold_max;
    longint bound;
    longint hot_base;
    longint other_base;
    int over;
    rng = new(seed * 53 + 3);
    cfg.place_carveout(4096);
    cfg.max_outstanding = HOT_PER_AGENT;
    bound = longint'(8 * cfg.trackers + 4) * longint'(HOT_S_D0 + 1) + HOT_TAIL;
    hot_base = 1800;
    other_base = 1900;
    bring_up();
    begin
      hn_op ops[$];
      for (int j = 0; j < 8; j++) begin
        hn_op op;
        op = mk(AOP_LOAD, ag(j), bl(hot_base + longint'(j) * cfg.sets, 15));
        env.push(op);
        ops.push_back(op);
        op = mk(AOP_LOAD, ag(j + 1), bl(other_base + longint'(j), 15));
        env.push(op);
        ops.push_back(op);
      end
      wait_all(ops, 100000);
      wait_idle();
    end
    hot_max = 0;
    cold_max = 0;
    over = 0;
    for (int wave = 0; wave < HOT_WAVES; wave++) begin
      hn_op ops[$];
      for (int a = 0; a < cfg.agents; a++) begin
        for (int k = 0; k < HOT_PER_AGENT; k++) begin
          hn_op   op;
          longint b;
          b = (a % 2 == 0) ? hot_base + longint'(rng.below(8)) * cfg.sets :
              other_base + longint'(rng.below(8));
          op = mk(AOP_LOAD, a, bl(b, int'(rng.below(15))));
          op.qos = '0;
          env.push(op);
          ops.push_back(op);
        end
      end
      wait_all(ops, 200000);
      foreach (ops[i]) begin
        longint t;
        t = ops[i].t_done - ops[i].t_start;
        if (ops[i].agent % 2 == 0 && t > hot_max) hot_max = t;
        if (ops[i].agent % 2 == 1 && t > cold_max) cold_max = t;
        if (t > bound) over++;
      end
      // lines go back to I, so that the next wave reads memory again
      foreach (ops[i]) begin
        hn_op ev;
        ev = mk(AOP_EVICT, ops[i].agent, ops[i].line);
        env.push(ev);
      end
      wait_idle();
    end
    $display("METRIC review_hot_set_longest=%0d", hot_max);
    $display("METRIC review_other_sets_longest=%0d", cold_max);
    expect_that(over == 0, $sformatf(
                "%0d requests took longer than %0d cycles (hot set %0d, other sets %0d)",
                over,
                bound,
                hot_max,
                cold_max
                ));
    check_no_error_logged("hot set beside other sets");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Victim chosen right after a hit wrote its way
  // ---------------------------------------------------------------------

  // The entry word of line x as memory holds it
  function dir_cw_t mem_entry(line_addr_t x);
    axi_addr_t a;
    beat_t b;
    a = entry_addr(x);
    b = env.mem.read_beat(a);
    return dir_cw_t'(b[int'(a[4:0])*8+:ENTRY_CW_W]);
  endfunction

  // A non-owner's EJECT brings block C into an empty set without changing
  // it, and seven GETS of other blocks of the set take the seven other
  // ways, whose fetches are held. A GETS to line 3 of C then hits the one
  // way that is not pending and writes its entry, and a GETS to a further
  // block follows 0 to 7 cycles after its REQ handshake. Its pass comes as
  // soon as the set is free and must choose C's way as the victim, which
  // is then dirty and written back. Memory must hold line 3 of C in P with
  // the first requester as owner, and a later GETS of the line goes to
  // that owner.
  task test_review_victim_after_hit();
    cfg.place_carveout(4096);
    bring_up();
    for (int r = 0; r < 8; r++) begin
      hn_op op;
      hn_op hit;
      hn_op miss;
      hn_op held[$];
      hn_mem_rd fills[$];
      line_addr_t xc;
      longint c;
      longint t0;
      int a_ej;
      int a_fill;
      int a_hit;
      int a_miss;
      int w0;
      dir_cw_t cw;
      string what;
      c = 2000 + longint'(r);
      xc = bl(c, 3);
      a_ej = ag(r);
      a_fill = ag(r + 1);
      a_hit = ag(r + 2);
      a_miss = ag(r + 3);
      what = $sformatf("round %0d: a miss %0d cycles after a hit in a set with one free way", r, r);

      op = mk(AOP_RAW, a_ej, bl(c, 15));
      op.raw_op = REQ_EJECT;
      do_op(op);
      expect_that(op.done && op.how == "WB_ACK", $sformatf(
                  "%s: a non-owner's EJECT answered with %s, want WB_ACK", what, op.how));
      wait_idle();

      // seven more blocks, their fetches held
      for (int i = 1; i < WAYS; i++) begin
        op = mk(AOP_LOAD, a_fill, bl(c + longint'(i) * cfg.sets, 15));
        env.push(op);
        held.push_back(op);
      end
      t0 = env.now;
      while (fills.size() < WAYS - 1 && env.now - t0 < RACE_SETUP) begin
        @(negedge vif.clk);
        for (int i = 1; i < WAYS; i++) begin
          hn_mem_rd f;
          bit known;
          f = open_read(fill_addr(bl(c + longint'(i) * cfg.sets, 15)));
          known = 0;
          foreach (fills[j]) if (fills[j] == f) known = 1;
          if (f != null && !known) begin
            f.due = env.now + HELD;
            fills.push_back(f);
          end
        end
      end
      expect_that(fills.size() == WAYS - 1, $sformatf(
                  "%s: %0d of %0d fetches held", what, fills.size(), WAYS - 1));
      wait_cycles(RACE_LEAD);

      w0  = writes_to_block(c);
      hit = start(AOP_LOAD, a_hit, xc);
      t0  = env.now;
      while ((env.ag[a_hit].ops.size() != 0 || env.ag[a_hit].req_q.size() != 0) &&
             env.now - t0 < RACE_SETUP)
      @(negedge vif.clk);
      repeat (r) @(negedge vif.clk);
      miss = start(AOP_LOAD, a_miss, bl(c + longint'(WAYS) * cfg.sets, 3));
      wait_op(hit);
      wait_op(miss);
      foreach (fills[i]) fills[i].due = env.now;
      wait_all(held, 100000);
      wait_idle();
      expect_op(hit, "DATA_E", CS_E, $sformatf("%s: the hit", what));
      expect_op(miss, "DATA_E", CS_E, $sformatf("%s: the miss", what));
      expect_that(writes_to_block(c) > w0, $sformatf("%s: the victim was written back", what));
      cw = mem_entry(xc);
      expect_that(cw.entry.state == DIR_P && int'(cw.entry.owner) == a_hit, $sformatf(
                  "%s: memory holds line 3 in state %0d owner %0d, want P(%0d)",
                  what,
                  cw.entry.state,
                  cw.entry.owner,
                  a_hit
                  ));
      load(ag(r + 4), xc, op);
      expect_op(op, "OWNER", CS_S, $sformatf("%s: a later GETS of line 3", what));
      wait_idle();
    end
    check_no_error_logged("misses right after a hit");
    finish_test();
  endtask

  function int writes_to_block(longint blk);
    axi_addr_t a;
    a = cfg.dir_base + axi_addr_t'(blk) * 64;
    return env.mem.n_aw_to.exists(a) ? env.mem.n_aw_to[a] : 0;
  endfunction

  task run_named(string name);
    case (name)
      "review_ahead_owner_race": test_review_ahead_owner_race();
      "review_ahead_evict_cross": test_review_ahead_evict_cross();
      "review_ahead_error": test_review_ahead_error();
      "review_ahead_io_write": test_review_ahead_io_write();
      "review_ahead_io_chained": test_review_ahead_io_chained();
      "review_ahead_decerr": test_review_ahead_decerr();
      "review_ahead_neighbour_recovery": test_review_ahead_neighbour_recovery();
      "review_chain_burst": test_review_chain_burst();
      "review_hot_set_wait": test_review_hot_set_wait();
      "review_victim_after_hit": test_review_victim_after_hit();
      default: ;
    endcase
  endtask
endclass
