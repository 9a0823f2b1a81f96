// Atomics and I/O writes through recovery, error counting, maintenance with
// a hashed slice and owner replies that break the agent rules
class hn_test_checks extends hn_test_errors;
  localparam int WAIT_BOUND = 500;
  localparam int COUNT_ROUNDS = 8;
  localparam int SKEW_MAX = 2;
  localparam int FIRST_ROUND_GAP = 16;
  localparam logic [APB_ADDR_W-1:0] ERR_LOST_ADDR = 'h058;
  typedef int int_q_t[$];

  // An I/O write through recovery ends well within this
  localparam int IO_RECOVERY_BOUND = 20000;
  // Partial write strobes: some bytes of each beat
  localparam line_strb_t IO_PART_STRB = {32'hF00F_0FF0, 32'h0F0F_F00F};

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"atomic_recovery", "io_recovery", "io_recovery_dirty", "err_count",
                        "maint_hash", "resolve_error"};
  endfunction

  // ---------------------------------------------------------------------
  // An atomic whose entry is uncorrectable, from the owner and from another
  // agent
  // ---------------------------------------------------------------------
  task atomic_round(hn_rng r, longint blk, int owner, int requester, string what);
    hn_op op;
    hn_op atomic;
    line_addr_t x;
    line_data_t g;
    logic [63:0] old;
    int bank;
    int row;
    int base;
    int b0;
    int b1;
    bit ok;
    x = bl(blk, 0);
    store(owner, x, op);
    wait_idle();
    locate_entry(mk(AOP_LOAD, ag(5), bl(blk, 1)), bank, row, ok);
    if (!ok) return;
    clear_log();
    mark_counts();
    base = slot_of(0) * ENTRY_CW_W;
    b0   = int'(r.below(ENTRY_CW_W));
    b1   = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
    inj.flip_now(KIND_DCD, bank, row, base + b0);
    inj.flip_now(KIND_DCD, bank, row, base + b1);

    atomic = mk(AOP_ATOMIC, requester, x);
    atomic.amo = AMO_ADD;
    atomic.dword = dword_idx_t'(r.below(8));
    atomic.value = r.next();
    g = env.chk.get(line_index(x));
    old = g[int'(atomic.dword)*64+:64];
    do_op(atomic);
    expect_that(atomic.done && !atomic.error && !atomic.poison, $sformatf(
                "%s: atomic completed", what));
    expect_that(atomic.dbids == 1, $sformatf("%s: %0d DBIDs, want 1", what, atomic.dbids));
    expect_that(atomic.operands == 1, $sformatf(
                "%s: %0d operands sent, want 1", what, atomic.operands));
    expect_that(atomic.result == old, $sformatf(
                "%s: old value %h, want %h", what, atomic.result, old));
    expect_state(owner, x, CS_I, $sformatf("%s: the owner was recalled", what));
    wait_idle();
    expect_count(ERR_UNCORR, 1, 1, what);
    expect_first(ERR_UNCORR, x, 1, what);

    op = mk(AOP_LOAD, ag(6), x);
    op.dword = atomic.dword;
    do_op(op);
    expect_op(op, "DATA_E", CS_E, $sformatf("%s: GETS after the atomic", what));
    expect_that(op.result == old + atomic.value, $sformatf(
                "%s: memory holds %h after the ADD, want %h", what, op.result, old + atomic.value));
  endtask

  task test_atomic_recovery();
    hn_rng r;
    r = new(seed * 59 + 43);
    cfg.place_carveout(4096);
    bring_up();
    start_inject();
    hn_model_set_option(HN_OPT_RECOVERY, 1);
    atomic_round(r, 62, ag(1), ag(2), "atomic from another agent through recovery");
    atomic_round(r, 60, ag(0), ag(0), "atomic from the owner through recovery");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // An I/O write whose entry is uncorrectable. The holders are recalled,
  // dirty data is written back, and the write is then served from I with
  // the data it brought at allocation.
  // ---------------------------------------------------------------------
  function hn_io_op io_line_write(line_addr_t x, int id, bit full, logic [63:0] seed_value);
    hn_io_op op;
    op = new();
    op.write = 1;
    op.id = id;
    op.addr = {x, 6'd0};
    op.beats = 2;
    for (int k = 0; k < 8; k++) op.wdata[k*64+:64] = mix64(seed_value + 64'(k));
    op.wstrb = full ? '1 : IO_PART_STRB;
    return op;
  endfunction

  // holders: agents that read the line first, the first of them storing
  // to it when dirty is set. delay: cycles added to the first holder's
  // answers, so its recall data reaches the home late in the recovery.
  task io_recovery_round(hn_rng r, longint blk, int holders[$], bit dirty, bit full, int delay,
                         int id, string what);
    hn_op op;
    hn_io_op io;
    line_addr_t x;
    line_data_t m;
    longint t0;
    int bank;
    int row;
    int base;
    int b0;
    int b1;
    bit ok;
    x = bl(blk, 0);
    foreach (holders[i]) begin
      if (i == 0 && dirty) store(holders[i], x, op);
      else if (holders.size() > 1) ifetch(holders[i], x, op);
      else load(holders[i], x, op);
    end
    wait_idle();
    locate_entry(mk(AOP_LOAD, ag(5), bl(blk, 1)), bank, row, ok);
    if (!ok) return;
    clear_log();
    mark_counts();
    base = slot_of(0) * ENTRY_CW_W;
    b0   = int'(r.below(ENTRY_CW_W));
    b1   = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
    inj.flip_now(KIND_DCD, bank, row, base + b0);
    inj.flip_now(KIND_DCD, bank, row, base + b1);

    cfg.out_delay[holders[0]] = delay;
    io = io_line_write(x, id, full, r.next());
    env.io.push(io);
    t0 = env.now;
    while (!io.done && env.now - t0 < IO_RECOVERY_BOUND) @(posedge vif.clk);
    expect_that(io.done && io.resp == AXI_RESP_OKAY, $sformatf(
                "%s: I/O write done %0d response %0d after %0d cycles", what, io.done, io.resp,
                env.now - t0));
    if (!io.done) return;
    wait_idle();
    cfg.out_delay[holders[0]] = 0;

    foreach (holders[i]) expect_state(holders[i], x, CS_I, $sformatf("%s: recalled", what));
    expect_that(hn_model_dir_state(longint'(x)) == int'(DIR_I), $sformatf(
                "%s: the model's entry is in state %0d, want I", what,
                hn_model_dir_state(longint'(x))));
    expect_count(ERR_UNCORR, 1, 1, what);
    expect_first(ERR_UNCORR, x, 1, what);
    m = env.mem.read_line(line_byte_addr(x));
    expect_that(m == env.chk.get(line_index(x)), $sformatf(
                "%s: memory of line %h\n  got  %h\n  want %h", what, x, m,
                env.chk.get(line_index(x))));

    load(ag(6), x, op);
    expect_op(op, "DATA_E", CS_E, $sformatf("%s: GETS after the write", what));
  endtask

  function int_q_t agents_of(int a, int b = -1);
    int_q_t q;
    q.push_back(a);
    if (b >= 0) q.push_back(b);
    return q;
  endfunction

  task test_io_recovery();
    hn_rng r;
    r = new(seed * 67 + 41);
    cfg.place_carveout(4096);
    bring_up();
    start_inject();
    hn_model_set_option(HN_OPT_RECOVERY, 1);
    io_recovery_round(r, 64, agents_of(ag(1)), 0, 1, 0, 1,
                      "full I/O write, clean owner, entry uncorrectable");
    io_recovery_round(r, 66, agents_of(ag(2)), 0, 0, 0, 2,
                      "partial I/O write, clean owner, entry uncorrectable");
    io_recovery_round(r, 68, agents_of(ag(1), ag(3)), 0, 0, 0, 3,
                      "partial I/O write, two sharers, entry uncorrectable");
    finish_test();
  endtask

  task test_io_recovery_dirty();
    hn_rng r;
    r = new(seed * 71 + 37);
    cfg.place_carveout(4096);
    bring_up();
    start_inject();
    hn_model_set_option(HN_OPT_RECOVERY, 1);
    io_recovery_round(r, 70, agents_of(ag(1)), 1, 1, 0, 1,
                      "full I/O write, dirty owner, entry uncorrectable");
    io_recovery_round(r, 72, agents_of(ag(2)), 1, 0, 0, 2,
                      "partial I/O write, dirty owner, entry uncorrectable");
    io_recovery_round(r, 74, agents_of(ag(3)), 1, 0, 300, 3,
                      "partial I/O write, dirty owner answering late, entry uncorrectable");
    io_recovery_round(r, 76, agents_of(ag(0)), 1, 1, 300, 4,
                      "full I/O write, dirty owner answering late, entry uncorrectable");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Uncorrectable errors from the tags, the entry words, the data buffer
  // and directory blocks from memory, all at once
  // ---------------------------------------------------------------------
  int site_bank;
  int site_entry_row;
  int site_tag_row;
  axi_addr_t site_block;
  bit site_watch;
  longint site_read[string];
  longint site_delay[string];
  string site_names[4] = '{"buffer", "memory", "entry", "tag"};

  // The first cycle each flipped site is read in
  task watch_sites();
    fork
      forever begin
        @(negedge vif.clk);
        if (site_watch) begin
          if (!site_read.exists("entry") && hn_sram_inject::vif.rd(KIND_DCD, site_bank) &&
              hn_sram_inject::vif.raddr(KIND_DCD, site_bank) == site_entry_row)
            site_read["entry"] = env.now + 1;
          if (!site_read.exists("tag") && hn_sram_inject::vif.rd(KIND_TAG, 0) &&
              hn_sram_inject::vif.raddr(KIND_TAG, 0) == site_tag_row)
            site_read["tag"] = env.now + 1;
          if (!site_read.exists("buffer") && inj.armed_hit >= 0 &&
              hn_sram_inject::vif.rd(KIND_DBUF, 0) &&
              hn_sram_inject::vif.raddr(KIND_DBUF, 0) == inj.armed_hit)
            site_read["buffer"] = env.now + 1;
          if (!site_read.exists("memory") && env.mem.o.rvalid && env.mem.cur_rd != null &&
              env.mem.cur_rd.addr == site_block)
            site_read["memory"] = env.now + 1;
        end
      end
    join_none
  endtask

  // One round: four sites prepared, flipped, then used within a few cycles
  task count_round(hn_rng r, int round, output bit coincide);
    hn_op ops[$];
    hn_op op;
    line_addr_t entry_line;
    line_addr_t tag_line;
    line_addr_t mem_line;
    line_addr_t buffer_line;
    longint entry_block;
    longint tag_block;
    longint mem_block;
    longint cycles[$];
    int chunk;
    int b0;
    int b1;
    longint delay[string];
    longint launched[string];
    bit entry_ok;
    bit tag_ok;
    bit mem_ok;
    longint t0;
    coincide = 0;
    entry_block = 130 + round;
    tag_block = 150 + round;
    mem_block = 170 + round;
    b0 = int'(r.below(ENTRY_CW_W));
    b1 = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;

    // the sites
    entry_line = bl(entry_block, 0);
    store(ag(0), entry_line, op);
    load(ag(3), bl(tag_block, 0), op);
    mem_line = bl(mem_block, 5);
    store(ag(0), mem_line, op);
    evict_block(mem_block, ag(1), mem_ok);
    buffer_line = ln(1800 + 16 * round);
    store(ag(6), buffer_line, op);
    wait_idle();
    locate_tag(mk(AOP_LOAD, ag(3), bl(tag_block + longint'(cfg.sets), 0)), site_tag_row, chunk,
               tag_ok);
    tag_line = bl(tag_block + longint'(cfg.sets), 1);
    locate_entry(mk(AOP_LOAD, ag(1), bl(entry_block, 1)), site_bank, site_entry_row, entry_ok);
    wait_idle();
    expect_that(entry_ok && tag_ok && mem_ok, $sformatf("round %0d: every error site found", round
                ));
    if (!(entry_ok && tag_ok && mem_ok)) return;

    // the flips
    clear_lost(round);
    mark_counts();
    site_block = cfg.dir_base + axi_addr_t'(mem_block) * 64;
    site_read.delete();
    site_watch = 1;
    inj.flip_now(KIND_DCD, site_bank, site_entry_row, slot_of(0) * ENTRY_CW_W + b0);
    inj.flip_now(KIND_DCD, site_bank, site_entry_row, slot_of(0) * ENTRY_CW_W + b1);
    inj.flip_now(KIND_TAG, 0, site_tag_row, chunk * TAG_CW_W + b0 % TAG_CW_W);
    inj.flip_now(KIND_TAG, 0, site_tag_row, chunk * TAG_CW_W + (b0 + 1) % TAG_CW_W);
    env.flip_bits(beat_addr(entry_addr(mem_line)), entry_mask(mem_line, b0, b1));

    // The flip waits for the write-back's own slot, because the memory
    // site's cold load reads its line ahead and may write bank 0 first.
    inj.disarm();

    // Each site is used so that its read lands on a common cycle, by the
    // delay from launch to read measured in the rounds before, and a small
    // random skew on top. The first round launches the write-back, and the
    // loads a few cycles later.
    foreach (site_names[i]) begin
      string site;
      site = site_names[i];
      delay[site] = longint'(r.below(SKEW_MAX + 1));
      if (site_delay.size() == $size(site_names)) begin
        longint most;
        most = 0;
        foreach (site_delay[k]) if (site_delay[k] > most) most = site_delay[k];
        delay[site] += most - site_delay[site];
      end else if (site != "buffer") begin
        delay[site] += FIRST_ROUND_GAP;
      end
    end
    t0 = env.now;
    while (launched.size() < $size(site_names) && env.now - t0 < WAIT_BOUND) begin
      foreach (site_names[i]) begin
        string site;
        site = site_names[i];
        if (launched.exists(site) || env.now - t0 < delay[site]) continue;
        launched[site] = env.now;
        case (site)
          "entry": ops.push_back(start(AOP_LOAD, ag(2), entry_line));
          "tag": ops.push_back(start(AOP_LOAD, ag(4), tag_line));
          "memory": ops.push_back(start(AOP_LOAD, ag(5), mem_line));
          default: begin
            op = start(AOP_EVICT, ag(6), buffer_line);
            inj.arm(KIND_DBUF, 0, 1, op);
            ops.push_back(op);
          end
        endcase
      end
      @(negedge vif.clk);
    end
    wait_ops(ops);
    wait_idle();
    site_watch = 0;
    expect_that(inj.armed_hit >= 0, $sformatf(
                "round %0d: the flip landed in the write-back's slot", round));
    foreach (ops[i]) begin
      expect_that(ops[i].done && !ops[i].error, $sformatf("round %0d: operation %0d done", round, i
                  ));
    end
    expect_that(env.mem.mem_poison.exists(line_byte_addr(buffer_line)), $sformatf(
                "round %0d: the flipped write-back beat reached memory poisoned", round));
    env.chk.poisoned[line_index(buffer_line)] = 1;
    foreach (site_read[k]) begin
      cycles.push_back(site_read[k]);
      if (launched.exists(k)) site_delay[k] = site_read[k] - launched[k];
    end
    expect_that(cycles.size() == 4, $sformatf(
                "round %0d: %0d of 4 flipped sites seen read", round, cycles.size()));
    foreach (cycles[i]) for (int j = 0; j < i; j++) if (cycles[i] == cycles[j]) coincide = 1;
    $display("round %0d: entry read at %0d, tag %0d, buffer %0d, memory beat %0d", round,
             site_read.exists("entry") ? site_read["entry"] : -1,
             site_read.exists("tag") ? site_read["tag"] : -1,
             site_read.exists("buffer") ? site_read["buffer"] : -1,
             site_read.exists("memory") ? site_read["memory"] : -1);

    // one count per error, and nothing of any other type
    expect_count(ERR_UNCORR, 4, 4, $sformatf("round %0d: four uncorrectable errors", round));
    for (int t = 0; t < ERR_TYPES; t++) begin
      if (t != int'(ERR_UNCORR))
        expect_count(t, 0, 0, $sformatf("round %0d: four uncorrectable errors", round));
    end
    expect_lost($sformatf("round %0d", round));
    inj.disarm();
  endtask

  // ERR_FIRST and ERR_LOST cleared with nothing in flight
  task clear_lost(int round);
    logic [31:0] v;
    apb_write(REG_ERR_FIRST, ERR_FIRST_VALID);
    apb_write(ERR_LOST_ADDR, 32'h0);
    apb_read(ERR_LOST_ADDR, v);
    expect_that(v == 0, $sformatf("round %0d: ERR_LOST %0d after a write", round, v));
    apb_read(REG_ERR_FIRST, v);
    expect_that((v & (ERR_FIRST_VALID | ERR_FIRST_OVERFLOW)) == 0, $sformatf(
                "round %0d: ERR_FIRST %h after clearing", round, v));
  endtask

  // ERR_FIRST records at most one event after its clear, so with no details
  // in flight the counts since the clear add up to ERR_LOST plus VALID. OVF
  // means an event went unrecorded, which ERR_LOST must show.
  task expect_lost(string what);
    logic [31:0] lost;
    logic [31:0] first;
    int total;
    int d;
    total = 0;
    for (int t = 0; t < ERR_TYPES; t++) begin
      count_since(t, d);
      total += d;
    end
    apb_read(ERR_LOST_ADDR, lost);
    apb_read(REG_ERR_FIRST, first);
    expect_that(
        longint'(lost) + longint'((first & ERR_FIRST_VALID) != 0) == longint'(total), $sformatf(
        "%s: ERR_LOST %0d and ERR_FIRST %h for %0d counted errors", what, lost, first, total));
    expect_that((first & ERR_FIRST_OVERFLOW) == 0 || lost != 0, $sformatf(
                "%s: ERR_FIRST %h shows an overflow with ERR_LOST at zero", what, first));
  endtask

  task test_err_count();
    hn_rng r;
    int same_cycle;
    bit coincide;
    r = new(seed * 61 + 47);
    cfg.place_carveout(4096);
    bring_up();
    start_inject();
    watch_sites();
    hn_model_set_option(HN_OPT_RECOVERY, 1);
    clear_log();
    same_cycle = 0;
    for (int round = 0; round < COUNT_ROUNDS; round++) begin
      count_round(r, round, coincide);
      same_cycle += int'(coincide);
    end
    $display("METRIC err_count_rounds_with_sites_read_in_one_cycle=%0d", same_cycle);
    expect_that(same_cycle > 0, "two or more error sites were read in one cycle in some round");
    expect_status(bit_of(ERR_UNCORR), bit_of(ERR_UNCORR), "uncorrectable errors at once");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Range flush and scrub recovery on a slice with hashed PA[8:6]
  // ---------------------------------------------------------------------
  task test_maint_hash();
    hn_op op;
    hn_rng r;
    line_data_t old[longint];
    line_addr_t x;
    line_data_t g;
    int bank;
    int row;
    int base;
    int b0;
    int b1;
    int d;
    bit ok;
    longint t0;
    r = new(seed * 67 + 53);
    cfg.slice = HASH_W'(5);
    cfg.hash0 = lidx_t'(r.next()) | lidx_t'(1);
    cfg.hash1 = lidx_t'(r.next()) | lidx_t'(2);
    cfg.hash2 = lidx_t'(r.next()) | lidx_t'(4);
    cfg.place_carveout(4096);
    bring_up();
    start_inject();
    hn_model_set_option(HN_OPT_RECOVERY, 1);
    clear_log();

    // range flush over lines in every state
    fill_mix(2000, 40, old);
    maint(0, ln(2000), ln(2039), 1, "range flush on a hashed slice");
    for (int i = 0; i < 40; i++) begin
      x = ln(2000 + i);
      expect_uncached(x, "range flush on a hashed slice");
      expect_in_memory(x, env.chk.get(line_index(x)), "range flush on a hashed slice");
    end
    check_no_error_logged("range flush on a hashed slice");

    // the scrubber finds an uncorrectable entry of a line in M and in S
    for (int k = 0; k < 2; k++) begin
      longint blk;
      blk = 64 + 2 * k;
      x = bl(blk, 0);
      if (k == 0) begin
        store(ag(0), x, op);
      end else begin
        load(ag(0), x, op);
        load(ag(1), x, op);
      end
      g = env.chk.get(line_index(x));
      wait_idle();
      locate_entry(mk(AOP_LOAD, ag(2), bl(blk, 1)), bank, row, ok);
      if (!ok) continue;
      mark_counts();
      base = slot_of(0) * ENTRY_CW_W;
      b0   = int'(r.below(ENTRY_CW_W));
      b1   = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
      inj.flip_now(KIND_DCD, bank, row, base + b0);
      inj.flip_now(KIND_DCD, bank, row, base + b1);
      apb_write(REG_SCRUB_RATE, SCRUB_FASTEST);
      apb_write(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_SCRUB));
      t0 = env.now;
      do begin
        wait_cycles(256);
        count_since(ERR_UNCORR, d);
      end while (d == 0 && env.now - t0 < SCRUB_BOUND);
      apb_write(REG_CTRL, 32'(1) << CTRL_ENABLE);
      wait_idle();
      expect_that(d >= 1, $sformatf(
                  "the scrubber logged the uncorrectable entry within %0d cycles", SCRUB_BOUND));
      expect_count(ERR_UNCORR, 1, 1, "an uncorrectable entry scrubbed until recovered");
      expect_uncached(x, "scrub recovery on a hashed slice");
      expect_in_memory(x, g, "scrub recovery on a hashed slice");
      load(ag(3), x, op);
      expect_op(op, "DATA_E", CS_E, "GETS after scrub recovery on a hashed slice");
    end
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Owner replies that break the agent rules while a GETS waits in PS
  // ---------------------------------------------------------------------
  localparam int REPLY_HOLD = 300;
  localparam int REPLY_AFTER_DATA = 100;

  // Until the owner has queued its reply to the forward, then the index of
  // that reply in its RSP queue
  task owner_reply(int owner, rsp_op_e op, output int at);
    longint t0;
    at = -1;
    t0 = env.now;
    while (at < 0 && env.now - t0 < WAIT_BOUND) begin
      @(posedge vif.clk);
      foreach (env.ag[owner].rsp_q[j]) if (env.ag[owner].rsp_q[j].op == op) at = j;
    end
    expect_that(at >= 0, $sformatf(
                "agent %0d queued %s within %0d cycles", owner, op.name(), WAIT_BOUND));
  endtask

  // The owner answers FWD_GETS with its data and then a clean reply in place
  // of PUTS (it held M) or PUTX (its PUTX was still queued)
  task clean_after_data(bit evicting, line_addr_t x, string what);
    hn_op op;
    hn_op reader;
    hn_op ev;
    hn_agent own;
    line_data_t g;
    longint last_beat;
    int at;
    own = env.ag[ag(0)];
    store(ag(0), x, op);
    g = env.chk.get(line_index(x));
    wait_idle();
    clear_log();
    mark_counts();
    cfg.out_delay[ag(0)] = REPLY_HOLD;
    if (evicting) begin
      own.hold_req = 1;
      ev = start(AOP_EVICT, ag(0), x);
      wait_cycles(2);
    end
    reader = start(AOP_LOAD, ag(1), x);
    owner_reply(ag(0), evicting ? RSP_PUTX : RSP_PUTS, at);
    if (at >= 0) begin
      last_beat = 0;
      foreach (own.dat_q_t[j]) if (own.dat_q_t[j] > last_beat) last_beat = own.dat_q_t[j];
      own.rsp_q[at].op = evicting ? RSP_EJECT : RSP_ACCEPTS;
      own.rsp_q_t[at]  = last_beat + REPLY_AFTER_DATA;
    end
    wait_op(reader);
    expect_op(reader, "OWNER", CS_S, $sformatf("%s: GETS served by the owner", what));
    own.hold_req = 0;
    if (evicting) begin
      wait_op(ev);
      expect_op(ev, "WB_ACK", CS_I, $sformatf("%s: the owner's PUTX after the forward", what));
    end
    cfg.out_delay[ag(0)] = 0;
    wait_idle();
    expect_count(ERR_PROTOCOL, 1, 1, what);
    for (int t = 0; t < ERR_TYPES; t++) begin
      if (t != int'(ERR_PROTOCOL)) expect_count(t, 0, 0, what);
    end
    expect_first(ERR_PROTOCOL, x, 1, what);
    expect_that(env.mem.read_line(line_byte_addr(x)) == g, $sformatf(
                "%s: the owner's data reached memory", what));

    // the entry resolved as the reply says: S{owner, reader} or S{reader}
    store(ag(2), x, op);
    expect_op(op, "DATA_E", CS_M, $sformatf("%s: GETX after the resolve", what));
    expect_state(ag(0), x, CS_I, $sformatf("%s: GETX after the resolve", what));
    expect_state(ag(1), x, CS_I, $sformatf("%s: GETX after the resolve", what));
    expect_that(op.acks == (evicting ? 1 : 2), $sformatf(
                "%s: GETX collected %0d acks, want %0d", what, op.acks, evicting ? 1 : 2));
  endtask

  // A reply that names a waiting tracker but comes from an agent that it
  // does not wait for
  task stray_reply(line_addr_t x, string what);
    hn_op op;
    hn_op reader;
    rsp_msg_t m;
    int at;
    store(ag(0), x, op);
    wait_idle();
    clear_log();
    mark_counts();
    cfg.out_delay[ag(0)] = REPLY_HOLD;
    reader = start(AOP_LOAD, ag(1), x);
    owner_reply(ag(0), RSP_PUTS, at);
    if (at >= 0) begin
      m = env.ag[ag(0)].rsp_q[at];
      m.op = RSP_ACCEPTS;
      m.src = agent_t'(ag(2));
      env.ag[ag(2)].rsp_q.push_back(m);
      env.ag[ag(2)].rsp_q_t.push_back(env.now);
    end
    wait_op(reader);
    expect_op(reader, "OWNER", CS_S, $sformatf("%s: GETS served by the owner", what));
    cfg.out_delay[ag(0)] = 0;
    wait_idle();
    expect_count(ERR_PROTOCOL, 1, 1, what);
    expect_first(ERR_PROTOCOL, x, 0, what);

    // the owner's own PUTS still resolved the line to S{owner, reader}
    store(ag(2), x, op);
    expect_op(op, "DATA_E", CS_M, $sformatf("%s: GETX after the resolve", what));
    expect_that(op.acks == 2, $sformatf("%s: GETX collected %0d acks, want 2", what, op.acks));
  endtask

  task test_resolve_error();
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    for (int i = 0; i < 4; i++) begin
      clean_after_data(0, ln(3100 + 2 * i), "ACCEPTS after the owner's data");
      clean_after_data(1, ln(3101 + 2 * i), "EJECT after the owner's data");
    end
    stray_reply(ln(3120), "owner reply from an agent that is not the owner");
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "atomic_recovery": test_atomic_recovery();
      "io_recovery": test_io_recovery();
      "io_recovery_dirty": test_io_recovery_dirty();
      "err_count": test_err_count();
      "maint_hash": test_maint_hash();
      "resolve_error": test_resolve_error();
      default: ;
    endcase
  endtask
endclass
