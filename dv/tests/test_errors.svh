// Errors and RAS: bit errors in the SRAMs and in directory blocks, poisoned
// memory data and error responses, the scrubber, flush and invalidate, the
// error log and its interrupt, and tracker timeouts
class hn_test_errors extends hn_test_base;
  hn_sram_inject inj;

  // Error log and maintenance fields
  localparam logic [31:0] ERR_ALL = 32'h7F;
  localparam logic [31:0] ERR_FIRST_VALID = 32'h100;
  localparam logic [31:0] ERR_FIRST_OVERFLOW = 32'h200;
  localparam logic [31:0] MAINT_INVAL = 32'h1;
  localparam logic [31:0] MAINT_RANGE = 32'h2;
  localparam logic [31:0] MAINT_GO = 32'h8000_0000;
  localparam int STATUS_MAINT_BUSY = 3;

  localparam int KIND_DCD = hn_sram_inject::KIND_DCD;
  localparam int KIND_TAG = hn_sram_inject::KIND_TAG;
  localparam int KIND_DBUF = hn_sram_inject::KIND_DBUF;

  // Reads per injected flip, as the requirements state them, and directory
  // reads from memory per flip (those are few, so they get a higher rate)
  localparam int SRAM_READS_PER_FLIP = 1000;
  localparam int MEM_DIR_READS_PER_FLIP = 100;
  // Random operations of the error tests, in every build
  localparam int RANDOM_OPS = 3200;

  localparam int MAINT_BOUND = 100000;
  localparam int IRQ_BOUND = 16;
  localparam int SCRUB_FASTEST = 1;
  localparam int SCRUB_BOUND = 400000;
  localparam int SCRUB_SETTLE = 20000;
  // Refused cycles after which a scrub pass goes ahead of the tracker pass,
  // and the most a scrub pass may be refused behind a stream of passes
  localparam int SCRUB_TURN_WAIT = 16;
  localparam int SCRUB_TURN_BOUND = 24;
  localparam int STREAM_SETS = 6;
  localparam int OWNER_REPLY_DELAY = 30000;

  logic [31:0] cnt_base[ERR_TYPES];

  // Entries of a directory-cache word run from one end or the other
  bit slot_rev;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
    inj = new(e, c, s);
  endfunction

  function bit knows(string name);
    return name inside {"ecc_single", "ecc_double", "ecc_neighbour", "poison", "scrub", "flush",
                        "irq", "timeout"};
  endfunction

  // ---------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------
  function string err_name(int t);
    err_type_e e;
    e = err_type_e'(t);
    return e.name();
  endfunction

  function logic [APB_ADDR_W-1:0] count_reg(int t);
    return REG_ERR_COUNT0 + APB_ADDR_W'(4 * t);
  endfunction

  task mark_counts();
    for (int t = 0; t < ERR_TYPES; t++) apb_read(count_reg(t), cnt_base[t]);
  endtask

  task count_since(int t, output int d);
    logic [31:0] v;
    apb_read(count_reg(t), v);
    d = int'(v - cnt_base[t]);
  endtask

  task expect_count(int t, int lo, int hi, string what);
    int d;
    count_since(t, d);
    expect_that(d >= lo && d <= hi, $sformatf(
                "%s: %s count went up by %0d, want %0d to %0d", what, err_name(t), d, lo, hi));
  endtask

  task clear_log();
    apb_write(REG_ERR_STATUS, ERR_ALL);
    apb_write(REG_ERR_FIRST, ERR_FIRST_VALID);
  endtask

  // ERR_STATUS holds every bit of want and nothing outside allowed
  task expect_status(logic [31:0] want, logic [31:0] allowed, string what);
    logic [31:0] v;
    apb_read(REG_ERR_STATUS, v);
    expect_that((v & want) == want && (v & ~allowed) == 0, $sformatf(
                "%s: ERR_STATUS %h, want %h set and nothing outside %h", what, v, want, allowed));
  endtask

  function logic [31:0] bit_of(err_type_e t);
    return 32'(1) << int'(t);
  endfunction

  // The first error since the log was cleared
  task expect_first(err_type_e t, line_addr_t line, bit check_addr, string what);
    logic [31:0] f;
    logic [31:0] lo;
    logic [31:0] hi;
    line_addr_t got;
    apb_read(REG_ERR_FIRST, f);
    expect_that((f & ERR_FIRST_VALID) != 0, $sformatf("%s: ERR_FIRST %h is not valid", what, f));
    expect_that(f[2:0] == 3'(t), $sformatf(
                "%s: first error type %0d, want %s", what, f[2:0], t.name()));
    if (check_addr) begin
      apb_read(REG_ERR_ADDR_LO, lo);
      apb_read(REG_ERR_ADDR_HI, hi);
      got = {hi[LINE_W-33:0], lo};
      expect_that(got == line, $sformatf("%s: error address %h, want %h", what, got, line));
    end
  endtask

  task wait_irq(bit level, string what);
    int n;
    n = 0;
    while (hn_sram_inject::vif.irq !== level && n < IRQ_BOUND) begin
      @(posedge vif.clk);
      n++;
    end
    expect_that(
        hn_sram_inject::vif.irq === level, $sformatf(
        "%s: interrupt %b after %0d cycles, want %b", what, hn_sram_inject::vif.irq, n, level));
  endtask

  task hold_irq(bit level, int cycles, string what);
    bit ok;
    ok = 1;
    repeat (cycles) begin
      @(posedge vif.clk);
      if (hn_sram_inject::vif.irq !== level) ok = 0;
    end
    expect_that(ok, $sformatf("%s: interrupt left %b", what, level));
  endtask

  // ---------------------------------------------------------------------
  // Injection
  // ---------------------------------------------------------------------
  task start_inject();
    expect_that(inj.self_check(), "flips reach the SRAM rows where the testbench reads them");
    fork
      forever begin
        @(negedge vif.clk);
        inj.step();
      end
    join_none
  endtask

  // Where a line's entry sits in memory, and a mask of entry bits in its beat
  function axi_addr_t entry_addr(line_addr_t x);
    return cfg.dir_base + axi_addr_t'(block_index(x)) * 64 + axi_addr_t'(entry_index(x)) * 4;
  endfunction

  function axi_addr_t beat_addr(axi_addr_t a);
    a[4:0] = '0;
    return a;
  endfunction

  function beat_t entry_mask(line_addr_t x, int b0, int b1);
    beat_t m;
    int base;
    m = '0;
    base = int'(entry_addr(x) & 'h1F) * 8;
    m[base+b0] = 1'b1;
    if (b1 >= 0) m[base+b1] = 1'b1;
    return m;
  endfunction

  function logic [ENTRY_CW_W-1:0] mem_entry(line_addr_t x);
    beat_t b;
    b = env.mem.read_beat(beat_addr(entry_addr(x)));
    return b[int'(entry_addr(x)&'h1F)*8+:ENTRY_CW_W];
  endfunction

  // A line of block blk
  function line_addr_t bl(longint blk, int entry);
    return ln(blk * 16 + longint'(entry));
  endfunction

  // Loads of other blocks of blk's set until blk's directory block in
  // memory changes, which is its write-back
  task evict_block(longint blk, int agent, output bit ok);
    axi_addr_t a0;
    axi_addr_t a1;
    beat_t w0;
    beat_t w1;
    a0 = cfg.dir_base + axi_addr_t'(blk) * 64;
    a1 = a0 + 32;
    w0 = env.mem.read_beat(a0);
    w1 = env.mem.read_beat(a1);
    ok = 0;
    for (int k = 1; k <= 3 * WAYS && !ok; k++) begin
      hn_op op;
      load(agent, bl(blk + longint'(k) * cfg.sets, 2), op);
      wait_idle();
      ok = env.mem.read_beat(a0) != w0 || env.mem.read_beat(a1) != w1;
    end
    expect_that(
        ok, $sformatf(
        "directory block %0d written back after loads of %0d blocks of its set", blk, 3 * WAYS));
  endtask

  // Agent numbers of the directed cases, folded into a reduced build
  function int ag(int i);
    return i % cfg.agents;
  endfunction

  function int slot_of(int ent);
    return slot_rev ? ENTRIES_PER_WORD - 1 - ent : ent;
  endfunction

  // The directory-cache row that holds op's line: op changes one entry of a
  // block already cached, and exactly one row may change with it
  task locate_entry(hn_op op, output int bank, output int row, output bit ok);
    longint keys[$];
    sram_row_t was;
    sram_row_t now_row;
    int slot;
    int hits;
    int ent;
    bank = -1;
    row = -1;
    ok  = 0;
    inj.snap(KIND_DCD);
    do_op(op);
    wait_idle();
    inj.changed(KIND_DCD, keys);
    if (keys.size() != 1) begin
      env.chk.error($sformatf("%0d directory-cache rows changed with one entry, want 1", keys.size()
                    ));
      return;
    end
    bank = inj.unit_of(keys[0]);
    row = inj.addr_of(keys[0]);
    was = inj.snap_rows[keys[0]];
    now_row = hn_sram_inject::vif.peek(KIND_DCD, bank, row);
    hits = 0;
    slot = -1;
    for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
      if (was[e*ENTRY_CW_W+:ENTRY_CW_W] !== now_row[e*ENTRY_CW_W+:ENTRY_CW_W]) begin
        slot = e;
        hits++;
      end
    end
    ent = int'(entry_index(op.line)) % ENTRIES_PER_WORD;
    if (hits != 1 || (slot != ent && slot != ENTRIES_PER_WORD - 1 - ent)) begin
      env.chk.error(
          $sformatf(
          "entry %0d changed %0d code words of its row, the last in slot %0d", ent, hits, slot));
      return;
    end
    slot_rev = (slot != ent);
    ok = 1;
  endtask

  // The tag row and the way's code word that a new block takes: op misses
  // in a set that already holds a block
  task locate_tag(hn_op op, output int row, output int chunk, output bit ok);
    longint keys[$];
    sram_row_t was;
    sram_row_t now_row;
    int hits;
    row = -1;
    chunk = -1;
    ok = 0;
    inj.snap(KIND_TAG);
    do_op(op);
    wait_idle();
    inj.changed(KIND_TAG, keys);
    if (keys.size() != 2 || inj.addr_of(keys[0]) != inj.addr_of(keys[1])) begin
      env.chk.error($sformatf(
                    "%0d tag rows changed with one allocation, want one in each copy", keys.size()
                    ));
      return;
    end
    row = inj.addr_of(keys[0]);
    was = inj.snap_rows[inj.key(KIND_TAG, 0, row)];
    now_row = hn_sram_inject::vif.peek(KIND_TAG, 0, row);
    hits = 0;
    for (int w = 0; w < WAYS; w++) begin
      if (was[w*TAG_CW_W+:TAG_CW_W] !== now_row[w*TAG_CW_W+:TAG_CW_W]) begin
        chunk = w;
        hits++;
      end
    end
    if (hits != 1) begin
      env.chk.error($sformatf("allocation changed %0d tag code words of its row, want 1", hits));
      return;
    end
    ok = 1;
  endtask

  // ---------------------------------------------------------------------
  // Single-bit errors
  // ---------------------------------------------------------------------
  task test_ecc_single();
    hn_op ops[$];
    hn_op op;
    hn_rng r;
    line_addr_t x;
    line_data_t g;
    int row;
    int chunk;
    bit ok;
    sram_row_t was;
    int d;
    int per_agent;
    r = new(seed * 37 + 19);
    per_agent = RANDOM_OPS / cfg.agents;
    cfg.place_carveout(4096);
    bring_up();
    start_inject();
    mark_counts();

    // memory: an entry in P comes back from memory with one bit flipped
    x = bl(40, 3);
    store(ag(0), x, op);
    evict_block(40, ag(1), ok);
    env.flip_bits(beat_addr(entry_addr(x)), entry_mask(x, int'(r.below(ENTRY_CW_W)), -1));
    load(ag(2), x, op);
    expect_op(op, "OWNER", CS_S, "GETS to P after a corrected fill");
    expect_count(ERR_CORRECTED, 1, 1, "single-bit error in a directory block from memory");
    expect_count(ERR_UNCORR, 0, 0, "single-bit error in a directory block from memory");

    // tag: one bit of a valid way's tag in copy A
    load(ag(3), bl(50, 0), op);
    locate_tag(mk(AOP_LOAD, ag(3), bl(50 + longint'(cfg.sets), 0)), row, chunk, ok);
    if (ok) begin
      mark_counts();
      was = hn_sram_inject::vif.peek(KIND_TAG, 0, row);
      inj.flip_now(KIND_TAG, 0, row, chunk * TAG_CW_W + int'(r.below(TAG_CW_W)));
      load(ag(4), bl(50 + longint'(cfg.sets), 1), op);
      expect_op(op, "DATA_E", CS_E, "GETS through a tag with a corrected error");
      wait_idle();
      expect_count(ERR_CORRECTED, 1, 2, "single-bit error in a tag");
      expect_count(ERR_UNCORR, 0, 0, "single-bit error in a tag");
      // ways never filled hold unknown bits in a four-state simulation
      expect_that(hn_sram_inject::vif.peek(KIND_TAG, 0, row) === was,
                  "the tag copy with the error was rewritten");
    end

    // data buffer: one bit of a write-back's first beat
    x = ln(1700);
    store(ag(5), x, op);
    g = env.chk.get(line_index(x));
    mark_counts();
    inj.arm(KIND_DBUF, 0, 0);
    evict(ag(5), x, op);
    wait_idle();
    expect_that(inj.armed_hit >= 0, "the write-back reached the data buffer");
    expect_that(env.mem.read_line(line_byte_addr(x)) == g,
                "the write-back reached memory corrected");
    expect_that(!env.mem.mem_poison.exists(line_byte_addr(x)),
                "a corrected write-back is not poisoned");
    expect_count(ERR_CORRECTED, 1, 2, "single-bit error in the data buffer");
    expect_count(ERR_UNCORR, 0, 0, "single-bit error in the data buffer");

    // random traffic and atomics with flips everywhere
    clear_log();
    mark_counts();
    stress_settings(r);
    for (int k = 0; k < hn_sram_inject::KINDS; k++) inj.rate[k] = SRAM_READS_PER_FLIP;
    inj.mem_rate = MEM_DIR_READS_PER_FLIP;
    inj.on = 1;
    gen_ops(r, per_agent, 2000, 24, 3000, 40, 50, MIX_AMO, ops);
    // lines 16 apart, so that directory blocks keep coming from memory
    gen_ops(r, per_agent, 0, 24, 24, 200, 30, MIX_DEFAULT, ops, 16);
    wait_all(ops, 4_000_000);
    wait_idle();
    inj.on = 0;
    inj.report();
    count_since(ERR_CORRECTED, d);
    $display("METRIC ecc_single_corrected=%0d", d);
    expect_that(d > 0, "corrected errors were counted under random traffic");
    expect_status(bit_of(ERR_CORRECTED), bit_of(ERR_CORRECTED) | bit_of(ERR_TIMEOUT),
                  "single-bit errors under random traffic");
    expect_count(ERR_UNCORR, 0, 0, "single-bit errors under random traffic");
    expect_count(ERR_FATAL, 0, 0, "single-bit errors under random traffic");
    expect_count(ERR_POISON, 0, 0, "single-bit errors under random traffic");
    for (int k = 0; k < hn_sram_inject::KINDS; k++) begin
      expect_that(inj.flips[k] > 0, $sformatf("some %s flips were injected", inj.kind_name(k)));
    end
    expect_that(inj.mem_flips > 0, "some directory blocks came from memory with a flip");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Double-bit errors
  // ---------------------------------------------------------------------
  task test_ecc_double();
    hn_op ops[$];
    hn_op op;
    hn_rng r;
    line_addr_t x;
    line_data_t g;
    int bank;
    int row;
    int chunk;
    int base;
    int b0;
    int b1;
    bit ok;
    sram_row_t was;
    int d;
    int per_agent;
    longint t0;
    r = new(seed * 41 + 23);
    per_agent = RANDOM_OPS / cfg.agents;
    cfg.place_carveout(4096);
    bring_up();
    start_inject();
    hn_model_set_option(HN_OPT_RECOVERY, 1);

    // directory-cache word: two bits of the requested entry, line in M
    x = bl(60, 0);
    store(ag(0), x, op);
    locate_entry(mk(AOP_LOAD, ag(1), bl(60, 1)), bank, row, ok);
    if (ok) begin
      clear_log();
      mark_counts();
      base = slot_of(0) * ENTRY_CW_W;
      b0   = int'(r.below(ENTRY_CW_W));
      b1   = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
      inj.flip_now(KIND_DCD, bank, row, base + b0);
      inj.flip_now(KIND_DCD, bank, row, base + b1);
      load(ag(2), x, op);
      expect_op(op, "DATA_E", CS_E, "GETS after broadcast recovery of an uncorrectable entry");
      expect_state(ag(0), x, CS_I, "recovery recalled the owner");
      wait_idle();
      expect_count(ERR_UNCORR, 1, 1, "double-bit error in a directory-cache entry");
      expect_first(ERR_UNCORR, x, 1, "double-bit error in a directory-cache entry");

      // two bits of entry 6, which nobody asks for while its neighbours are
      // used: logged before the entry itself is requested, then recovered
      mark_counts();
      base = slot_of(6) * ENTRY_CW_W;
      inj.flip_now(KIND_DCD, bank, row, base + b0);
      inj.flip_now(KIND_DCD, bank, row, base + b1);
      for (int k = 0; k < 8; k++) begin
        hn_op o;
        load(ag(4 + k), bl(60, 2 + k % 4), o);
        expect_that(o.done && !o.error, $sformatf("neighbour access %0d completed", k));
      end
      wait_idle();
      expect_count(ERR_UNCORR, 1, 1, "an uncorrectable entry read with 8 neighbour accesses");
      load(ag(8), bl(60, 6), op);
      expect_op(op, "DATA_E", CS_E, "GETS of the uncorrectable neighbour after recovery");
      wait_idle();
      expect_count(ERR_UNCORR, 1, 1, "the uncorrectable neighbour looked up and recovered");

      // two bits of idle entry 7 with the scrubber at its highest rate: the
      // scrubber finds it, recovers it and the entry is I again
      wait_idle();
      was  = hn_sram_inject::vif.peek(KIND_DCD, bank, row);
      base = slot_of(7) * ENTRY_CW_W;
      mark_counts();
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
                  "the scrubber logged the uncorrectable idle entry within %0d cycles", SCRUB_BOUND
                  ));
      expect_count(ERR_UNCORR, 1, 1, "an uncorrectable idle entry scrubbed until recovered");
      expect_that(hn_sram_inject::vif.peek(KIND_DCD, bank, row
                  ) [base+:ENTRY_CW_W] === was[base+:ENTRY_CW_W],
                  "the scrubbed entry was recovered to I");
    end

    // tag: two bits of one way's code word in copy A
    load(ag(3), bl(70, 0), op);
    locate_tag(mk(AOP_LOAD, ag(3), bl(70 + longint'(cfg.sets), 0)), row, chunk, ok);
    if (ok) begin
      mark_counts();
      was = hn_sram_inject::vif.peek(KIND_TAG, 0, row);
      b0  = int'(r.below(TAG_CW_W));
      b1  = (b0 + 1 + int'(r.below(TAG_CW_W - 1))) % TAG_CW_W;
      inj.flip_now(KIND_TAG, 0, row, chunk * TAG_CW_W + b0);
      inj.flip_now(KIND_TAG, 0, row, chunk * TAG_CW_W + b1);
      load(ag(4), bl(70 + longint'(cfg.sets), 1), op);
      expect_op(op, "DATA_E", CS_E, "GETS through a tag copy with an uncorrectable error");
      load(ag(5), bl(70 + longint'(cfg.sets), 0), op);
      expect_op(op, "OWNER", CS_S, "the block's entries survived the tag error");
      wait_idle();
      expect_count(ERR_UNCORR, 1, 2, "double-bit error in one tag copy");
      expect_count(ERR_FATAL, 0, 0, "double-bit error in one tag copy");
      // ways never filled hold unknown bits in a four-state simulation
      expect_that(hn_sram_inject::vif.peek(KIND_TAG, 0, row) === was,
                  "the bad tag copy was rewritten from the good one");
    end

    // memory: the block of a line in M comes back with two bits of its
    // entry flipped, and the dirty copy must reach memory
    x = bl(80, 5);
    store(ag(0), x, op);
    g = env.chk.get(line_index(x));
    evict_block(80, ag(1), ok);
    mark_counts();
    b0 = int'(r.below(ENTRY_CW_W));
    b1 = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
    env.flip_bits(beat_addr(entry_addr(x)), entry_mask(x, b0, b1));
    load(ag(2), x, op);
    expect_op(op, "DATA_E", CS_E, "GETS after recovery of an entry uncorrectable in memory");
    expect_state(ag(0), x, CS_I, "recovery recalled the owner");
    wait_idle();
    expect_that(env.mem.read_line(line_byte_addr(x)) == g, "the owner's dirty data reached memory");
    expect_count(ERR_UNCORR, 1, 1, "double-bit error in a directory block from memory");

    // memory: a cold block arrives with two bits of entry 12 flipped while
    // entry 3 is requested; the fill logs it, entry 12 recovers when asked
    mark_counts();
    x = bl(85, 12);
    env.flip_bits(beat_addr(entry_addr(x)), entry_mask(x, b0, b1));
    load(ag(3), bl(85, 3), op);
    expect_op(op, "DATA_E", CS_E, "GETS to a block whose fill has another entry uncorrectable");
    wait_idle();
    expect_count(ERR_UNCORR, 1, 1, "fill with an uncorrectable entry that was not requested");
    load(ag(4), x, op);
    expect_op(op, "DATA_E", CS_E, "GETS of the entry that arrived uncorrectable");
    wait_idle();
    expect_count(ERR_UNCORR, 1, 1, "the entry that arrived uncorrectable looked up");

    // data buffer: two bits of one code word of a write-back's first beat
    x = ln(1800);
    store(ag(6), x, op);
    g = env.chk.get(line_index(x));
    mark_counts();
    inj.arm(KIND_DBUF, 0, 1);
    evict(ag(6), x, op);
    wait_idle();
    expect_that(inj.armed_hit >= 0, "the write-back reached the data buffer");
    expect_that(env.mem.mem_poison.exists(line_byte_addr(x)),
                "the beat with the uncorrectable error reached memory poisoned");
    expect_count(ERR_UNCORR, 1, 2, "double-bit error in the data buffer");
    env.chk.poisoned[line_index(x)] = 1;
    load(ag(7), x, op);
    expect_that(op.done && !op.error && op.poison, "the poisoned line is delivered as poisoned");

    // random traffic with double flips everywhere
    hn_model_set_option(HN_OPT_POISON, 1);
    env.chk.poison_any = 1;
    mark_counts();
    stress_settings(r);
    inj.dbl = 1;
    inj.mem_dbl = 1;
    for (int k = 0; k < hn_sram_inject::KINDS; k++) inj.rate[k] = SRAM_READS_PER_FLIP;
    inj.mem_rate = MEM_DIR_READS_PER_FLIP;
    inj.on = 1;
    gen_ops(r, per_agent, 2000, 24, 3000, 40, 50, MIX_DEFAULT, ops);
    gen_ops(r, per_agent, 0, 24, 24, 200, 30, MIX_DEFAULT, ops, 16);
    wait_all(ops, 4_000_000);
    wait_idle();
    inj.on = 0;
    inj.report();
    count_since(ERR_UNCORR, d);
    $display("METRIC ecc_double_uncorrectable=%0d", d);
    expect_that(d > 0, "uncorrectable errors were counted under random traffic");
    expect_count(ERR_FATAL, 0, 0, "double-bit errors under random traffic");
    for (int k = 0; k < hn_sram_inject::KINDS; k++) begin
      expect_that(inj.flips[k] > 0, $sformatf("some %s flips were injected", inj.kind_name(k)));
    end
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // A flip in an entry nobody asks for, then its neighbours are used
  // ---------------------------------------------------------------------
  task neighbour_round(int bank, int row, int ent, line_addr_t lines[$], int b, int round);
    sram_row_t was;
    int base;
    was  = hn_sram_inject::vif.peek(KIND_DCD, bank, row);
    base = slot_of(ent) * ENTRY_CW_W;
    inj.flip_now(KIND_DCD, bank, row, base + b);
    for (int k = 0; k < 24; k++) begin
      hn_op o;
      line_addr_t y;
      y = lines[k%lines.size()];
      case (k % 4)
        0: load((k + round) % cfg.agents, y, o);
        1: store((k + round + 1) % cfg.agents, y, o);
        2: ifetch((k + round + 2) % cfg.agents, y, o);
        default: evict((k + round + 1) % cfg.agents, y, o);
      endcase
      expect_that(o.done && !o.error, $sformatf("neighbour access %0d completed", k));
    end
    wait_idle();
    expect_that(hn_sram_inject::vif.peek(KIND_DCD, bank, row
                ) [base+:ENTRY_CW_W] === was[base+:ENTRY_CW_W], $sformatf(
                "round %0d: the flipped entry was stored back corrected", round));
  endtask

  task test_ecc_neighbour();
    hn_op op;
    line_addr_t lines[$];
    line_addr_t x;
    logic [ENTRY_CW_W-1:0] orig;
    int bank;
    int row;
    bit ok;
    int b0;
    int b1;
    hn_rng r;
    r = new(seed * 43 + 29);
    cfg.place_carveout(4096);
    bring_up();
    start_inject();

    // SRAM: entry 5 of word 0 of block 90 is never requested
    load(ag(0), bl(90, 0), op);
    locate_entry(mk(AOP_LOAD, ag(1), bl(90, 1)), bank, row, ok);
    if (ok) begin
      for (int e = 0; e < ENTRIES_PER_WORD; e++) if (e != 5) lines.push_back(bl(90, e));
      b0 = int'(r.below(ENTRY_CW_W));
      b1 = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
      clear_log();
      mark_counts();
      neighbour_round(bank, row, 5, lines, b0, 0);
      expect_count(ERR_CORRECTED, 1, 1, "flip in a neighbour entry");
      expect_count(ERR_UNCORR, 0, 0, "flip in a neighbour entry");
      expect_first(ERR_CORRECTED, '0, 0, "flip in a neighbour entry");
      // a second flip in the same entry meets a clean entry
      neighbour_round(bank, row, 5, lines, b1, 1);
      expect_count(ERR_CORRECTED, 2, 2, "second flip in the same neighbour entry");
      expect_count(ERR_UNCORR, 0, 0, "second flip in the same neighbour entry");
      load(ag(2), bl(90, 5), op);
      expect_op(op, "DATA_E", CS_E, "the neighbour entry itself is intact");
    end

    // memory: entry 9 of block 100 has a stored flip, its neighbours are
    // used and the block is evicted; it must go back to memory corrected
    x = bl(100, 9);
    orig = mem_entry(x);
    b0 = int'(r.below(ENTRY_CW_W));
    b1 = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
    env.mem.mem[beat_addr(entry_addr(x))] = env.mem.read_beat(entry_addr(x)) ^
        entry_mask(x, b0, -1);
    mark_counts();
    for (int k = 0; k < 16; k++) begin
      if (k == 9) continue;
      if (k % 2 == 0) load(k % cfg.agents, bl(100, k), op);
      else store(k % cfg.agents, bl(100, k), op);
    end
    expect_count(ERR_CORRECTED, 1, 1, "stored flip in a directory block, neighbours used");
    evict_block(100, ag(3), ok);
    expect_that(mem_entry(x) == orig, "the block went back to memory with the entry corrected");
    env.mem.mem[beat_addr(entry_addr(x))] = env.mem.read_beat(entry_addr(x)) ^
        entry_mask(x, b1, -1);
    load(ag(4), bl(100, 9), op);
    expect_op(op, "DATA_E", CS_E, "GETS of the entry that had the stored flips");
    expect_count(ERR_CORRECTED, 2, 2, "second stored flip in the same entry");
    expect_count(ERR_UNCORR, 0, 0, "second stored flip in the same entry");

    // memory: the block is only looked up, never changed (a non-owner's
    // EJECT), so only the correction makes it dirty
    x = bl(110, 4);
    orig = mem_entry(x);
    env.mem.mem[beat_addr(entry_addr(x))] = env.mem.read_beat(entry_addr(x)) ^
        entry_mask(x, b0, -1);
    mark_counts();
    op = mk(AOP_RAW, ag(5), bl(110, 6));
    op.raw_op = REQ_EJECT;
    do_op(op);
    expect_that(op.done && op.how == "WB_ACK", $sformatf(
                "EJECT from a non-owner answered with %s, want WB_ACK", op.how));
    expect_count(ERR_CORRECTED, 1, 1, "stored flip in a block that is only looked up");
    evict_block(110, ag(3), ok);
    expect_that(mem_entry(x) == orig, "a corrected fill was written back although nothing changed");
    expect_count(ERR_UNCORR, 0, 0, "stored flips in directory blocks");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Poisoned memory data and error responses
  // ---------------------------------------------------------------------
  function hn_io_op io_read(line_addr_t line, int id, int beats);
    hn_io_op op;
    op = new();
    op.id = id;
    op.beats = beats;
    op.addr = {line, 6'd0};
    return op;
  endfunction

  task io_wait(hn_io_op op);
    longint t0;
    env.io.push(op);
    t0 = env.now;
    while (!op.done && env.now - t0 < longint'(cfg.watchdog)) @(posedge vif.clk);
    expect_that(op.done, $sformatf("I/O read %h completed", op.addr));
  endtask

  task test_poison();
    hn_op op;
    hn_io_op io;
    line_addr_t x;
    line_data_t prior;
    axi_addr_t a;
    bring_up();
    clear_log();
    mark_counts();

    // GETS and GET_INSTR of a poisoned line in I
    x = ln(1200);
    env.poison_line(x);
    load(ag(0), x, op);
    expect_op(op, "DATA_E", CS_E, "GETS of a poisoned line");
    expect_that(op.poison, "GETS of a poisoned line: DATA_E marked as poisoned");
    expect_first(ERR_POISON, x, 1, "GETS of a poisoned line");
    x = ln(1201);
    env.poison_line(x);
    ifetch(ag(1), x, op);
    expect_op(op, "DATA_S", CS_S, "GET_INSTR of a poisoned line");
    expect_that(op.poison, "GET_INSTR of a poisoned line: DATA_S marked as poisoned");
    ifetch(ag(2), x, op);
    expect_that(op.poison, "second reader of a poisoned line in S gets it poisoned");

    // I/O reads: line in I, and line in S
    x = ln(1202);
    env.poison_line(x);
    io = io_read(x, 1, 2);
    io.expect_err = 1;
    io_wait(io);
    io = io_read(x, 2, 1);
    io.expect_err = 1;
    io_wait(io);
    x = ln(1203);
    env.poison_line(x);
    ifetch(ag(3), x, op);
    io = io_read(x, 3, 2);
    io.expect_err = 1;
    io_wait(io);

    // atomics: poisoned result, no ALU write
    for (int i = 0; i < 2; i++) begin
      hn_op am;
      x = ln(1204 + i);
      env.poison_line(x);
      if (i == 1) begin
        ifetch(ag(4), x, op);
        ifetch(ag(5), x, op);
      end
      a = line_byte_addr(x);
      prior = env.mem.read_line(a);
      am = mk(AOP_ATOMIC, ag(6), x);
      am.amo = AMO_ADD;
      am.dword = dword_idx_t'(i + 1);
      am.value = 64'h1111;
      do_op(am);
      expect_op(am, "ATOMIC_RESULT", CS_I, "atomic on a poisoned line");
      expect_that(am.poison, "atomic on a poisoned line: result marked as poisoned");
      wait_idle();
      expect_that(env.mem.read_line(a) == prior, "atomic on a poisoned line left memory unchanged");
      if (env.mem.mem.exists(a) || env.mem.mem.exists(a + 32)) begin
        expect_that(env.mem.mem_poison.exists(a) && env.mem.mem_poison.exists(a + 32),
                    "a poisoned line written back keeps its poison");
      end
    end

    // read error response: treated as poison
    x = ln(1210);
    a = line_byte_addr(x);
    env.mem.rd_err_beat[a] = 1;
    env.chk.poisoned[line_index(x)] = 1;
    io = io_read(x, 4, 2);
    io.expect_err = 1;
    io_wait(io);
    load(ag(7), x, op);
    expect_that(op.done && !op.error && op.poison, "line read with SLVERR arrives poisoned");
    wait_idle();
    // 13 line reads, each logged once or once a beat
    expect_count(ERR_POISON, 13, 26, "poisoned reads and error responses");

    // write error response
    mark_counts();
    x = ln(1211);
    store(ag(8), x, op);
    env.mem.wr_err_line[line_byte_addr(x)] = 1;
    evict(ag(8), x, op);
    expect_op(op, "DBID", CS_I, "PUTX whose memory write fails");
    wait_idle();
    expect_count(ERR_MEMORY, 1, 1, "memory write answered with SLVERR");
    expect_status(bit_of(ERR_POISON) | bit_of(ERR_MEMORY), bit_of(ERR_POISON) | bit_of(ERR_MEMORY),
                  "poison and memory errors");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Scrubber
  // ---------------------------------------------------------------------

  // Traffic on the 8 blocks of each of STREAM_SETS sets keeps a tracker
  // pass on offer at D0 in nearly every cycle. One set alone cannot fill D0,
  // because the pass scheduler only offers passes of free sets. Every scrub
  // pass must still be taken within SCRUB_TURN_BOUND refused cycles, and
  // some must have waited SCRUB_TURN_WAIT cycles beside a tracker pass, or
  // the case was not met.
  task scrub_behind_stream();
    hn_rng r;
    hn_op ops[$];
    longint blks[$];
    bit watch;
    int refused;
    int beside;
    int longest;
    int crowded;
    int taken;
    r = new(seed * 61 + 5);
    for (int set_index = 0; set_index < STREAM_SETS; set_index++) begin
      for (int k = 0; k < WAYS; k++) blks.push_back(3 + set_index + longint'(k) * cfg.sets);
    end
    foreach (blks[k]) begin
      hn_op op;
      op = mk(AOP_LOAD, k % cfg.agents, bl(blks[k], 0));
      env.push(op);
      ops.push_back(op);
    end
    wait_all(ops, 200000);
    wait_idle();
    ops.delete();

    for (int k = 0; k < 60; k++) begin
      for (int a = 0; a < cfg.agents; a++) begin
        hn_op op;
        int   p;
        p  = int'(r.below(100));
        op = mk(p < 50 ? AOP_LOAD : (p < 80 ? AOP_STORE : AOP_EVICT), a,
                bl(blks[r.below(blks.size())], int'(r.below(16))));
        op.dword = dword_idx_t'(r.below(8));
        env.push(op);
        ops.push_back(op);
      end
    end
    watch = 1;
    fork
      while (watch) begin
        @(negedge vif.clk);
        if (hn_sram_inject::vif.scrub_take) begin
          taken++;
          if (refused >= SCRUB_TURN_WAIT && beside == refused) crowded++;
          if (refused > longest) longest = refused;
          refused = 0;
          beside  = 0;
        end else if (hn_sram_inject::vif.scrub_offer) begin
          refused++;
          if (hn_sram_inject::vif.pass_offer) beside++;
        end
      end
    join_none
    wait_all(ops, 2_000_000);
    watch = 0;
    if (refused > longest) longest = refused;
    $display("METRIC scrub_behind_stream_taken=%0d", taken);
    $display("METRIC scrub_behind_stream_crowded=%0d", crowded);
    $display("METRIC scrub_behind_stream_longest_refusal=%0d", longest);
    expect_that(crowded > 0, $sformatf(
                "a scrub pass was refused for %0d cycles beside a tracker pass in every one",
                SCRUB_TURN_WAIT));
    expect_that(longest <= SCRUB_TURN_BOUND, $sformatf(
                "a scrub pass behind a stream to one set was refused for %0d cycles, bound %0d",
                longest, SCRUB_TURN_BOUND));
    wait_idle();
  endtask

  task test_scrub();
    hn_op ops[$];
    hn_rng r;
    longint keys[$];
    longint picked[$];
    longint pending[$];
    int rewritten;
    sram_row_t saved[$];
    int d;
    int left;
    longint t0;
    r = new(seed * 47 + 31);
    cfg.place_carveout(4096);
    bring_up();
    start_inject();
    inj.snap(KIND_DCD);
    apb_write(REG_SCRUB_RATE, SCRUB_FASTEST);
    apb_write(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_SCRUB));
    scrub_behind_stream();
    clear_log();
    mark_counts();

    // 12 blocks in one set under every agent, lines elsewhere, and flips in
    // the rows the pipeline reads and in rows nobody reads
    stress_settings(r);
    cfg.cache_cap = 0;
    for (int k = 0; k < 150; k++) begin
      for (int a = 0; a < cfg.agents; a++) begin
        hn_op   op;
        longint blk;
        if (r.pct(60)) blk = 7 + longint'(r.below(12)) * cfg.sets;
        else blk = 200 + longint'(r.below(400));
        op = mk(
            r.pct(
                50
            ) ? AOP_LOAD : (r.pct(
                60
            ) ? AOP_STORE : AOP_EVICT),
            a,
            bl(
                blk, int'(r.below(16)))
        );
        op.dword = dword_idx_t'(r.below(8));
        env.push(op);
        ops.push_back(op);
      end
    end
    inj.rate[KIND_DCD] = 300;
    inj.on = 1;
    fork
      begin
        while (!test_over && inj.on) begin
          int bank;
          int row;
          wait_cycles(r.range(50, 400));
          bank = int'(r.below(hn_sram_inject::vif.unit_count(KIND_DCD)));
          row = int'(r.below(hn_sram_inject::vif.rows(KIND_DCD)));
          if (inj.may_flip(KIND_DCD, bank, row)) begin
            inj.flip_now(KIND_DCD, bank, row, int'(r.below(DWORD_W)));
            inj.flips[KIND_DCD]++;
          end
        end
      end
    join_none
    wait_all(ops, 4_000_000);
    wait_idle();
    inj.on = 0;
    inj.report();
    wait_cycles(SCRUB_SETTLE);
    count_since(ERR_CORRECTED, d);
    $display("METRIC scrub_corrected_under_traffic=%0d", d);
    expect_that(d > 0, "corrected errors were counted with the scrubber running");
    expect_status(bit_of(ERR_CORRECTED), bit_of(ERR_CORRECTED) | bit_of(ERR_TIMEOUT),
                  "scrubbing with correctable errors");

    // quiet: one flip in each of 8 rows that hold data; the scrubber alone
    // must find and rewrite them, one count each
    inj.changed(KIND_DCD, keys);
    for (int i = 0; i < 4 * keys.size() && picked.size() < 8; i++) begin
      longint k;
      bit dup;
      k   = keys[r.below(keys.size())];
      dup = inj.latent.exists(k);
      foreach (picked[j]) if (picked[j] == k) dup = 1;
      if (!dup) picked.push_back(k);
    end
    expect_that(picked.size() == 8, $sformatf("%0d written rows to flip, want 8", picked.size()));
    // flips still waiting from the traffic phase count when the scrubber
    // rewrites them
    foreach (inj.latent[k]) pending.push_back(k);
    mark_counts();
    foreach (picked[i]) begin
      saved.push_back(hn_sram_inject::vif.peek(
                      KIND_DCD, inj.unit_of(picked[i]), inj.addr_of(picked[i])));
      inj.flip_now(KIND_DCD, inj.unit_of(picked[i]), inj.addr_of(picked[i]), int'(r.below(DWORD_W
                   )));
    end
    t0 = env.now;
    do begin
      wait_cycles(256);
      left = 0;
      foreach (picked[i]) begin
        if (hn_sram_inject::vif.peek(
                KIND_DCD, inj.unit_of(picked[i]), inj.addr_of(picked[i])
            ) !== saved[i])
          left++;
      end
    end while (left > 0 && env.now - t0 < SCRUB_BOUND);
    expect_that(left == 0, $sformatf(
                "%0d of %0d flipped rows not rewritten by the scrubber in %0d cycles",
                left,
                picked.size(),
                SCRUB_BOUND
                ));
    foreach (pending[i]) if (!inj.latent.exists(pending[i])) rewritten++;
    expect_count(ERR_CORRECTED, picked.size() + rewritten, picked.size() + rewritten,
                 "scrubber alone on flipped rows");
    expect_count(ERR_UNCORR, 0, 0, "scrubber alone on flipped rows");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Flush and invalidate
  // ---------------------------------------------------------------------
  task maint(bit inval, line_addr_t first, line_addr_t last, bit range, string what);
    logic [31:0] v;
    longint t0;
    apb_write(REG_MAINT_ADDR_LO, first[31:0]);
    apb_write(REG_MAINT_ADDR_HI, 32'(first[LINE_W-1:32]));
    if (range) begin
      apb_write(REG_MAINT_END_LO, last[31:0]);
      apb_write(REG_MAINT_END_HI, 32'(last[LINE_W-1:32]));
    end
    hn_model_maint(env.now, int'(inval), longint'(line_index(first)), longint'(line_index(
                   range ? last : first)));
    apb_write(REG_MAINT_CMD, MAINT_GO | (inval ? MAINT_INVAL : 0) | (range ? MAINT_RANGE : 0));
    t0 = env.now;
    do begin
      wait_cycles(16);
      apb_read(REG_MAINT_CMD, v);
    end while ((v & MAINT_GO) != 0 && env.now - t0 < MAINT_BOUND);
    expect_that((v & MAINT_GO) == 0, $sformatf("%s: still busy after %0d cycles", what, MAINT_BOUND
                ));
    apb_read(REG_STATUS, v);
    expect_that(!v[STATUS_MAINT_BUSY], $sformatf("%s: STATUS shows maintenance busy", what));
    hn_model_maint_done(env.now);
    // written-back lines may still be on their way to memory
    wait_idle();
  endtask

  function void expect_uncached(line_addr_t x, string what);
    foreach (env.ag[a]) expect_state(a, x, CS_I, what);
  endfunction

  function void expect_in_memory(line_addr_t x, line_data_t want, string what);
    expect_that(env.mem.read_line(line_byte_addr(x)) == want, $sformatf(
                "%s: memory holds line %h's last value", what, x));
  endfunction

  // A mix of states on lines first..first+n-1; returns the values memory
  // held before each line was stored to
  task fill_mix(longint first, int n, ref line_data_t old[longint]);
    for (int i = 0; i < n; i++) begin
      hn_op op;
      line_addr_t x;
      x = ln(first + i);
      old[first+i] = env.chk.get(line_index(x));
      case (i % 5)
        0: store(i % cfg.agents, x, op);
        1: load(i % cfg.agents, x, op);
        2: begin
          ifetch(i % cfg.agents, x, op);
          ifetch((i + 1) % cfg.agents, x, op);
          ifetch((i + 2) % cfg.agents, x, op);
        end
        3: ;
        default: begin
          store(i % cfg.agents, x, op);
          load((i + 3) % cfg.agents, x, op);
        end
      endcase
    end
  endtask

  task test_flush();
    hn_op op;
    hn_op ops[$];
    hn_rng r;
    line_addr_t x;
    line_data_t g;
    line_data_t old[longint];
    r = new(seed * 53 + 37);
    bring_up();
    clear_log();

    // flush by address: M, E, S and uncached
    x = ln(1300);
    store(ag(0), x, op);
    g = env.chk.get(line_index(x));
    maint(0, x, x, 0, "flush of a line in M");
    expect_uncached(x, "flush of a line in M");
    expect_in_memory(x, g, "flush of a line in M");
    load(ag(5), x, op);
    expect_op(op, "DATA_E", CS_E, "GETS after a flush");
    x = ln(1301);
    load(ag(1), x, op);
    maint(0, x, x, 0, "flush of a line in E");
    expect_uncached(x, "flush of a line in E");
    x = ln(1302);
    ifetch(ag(2), x, op);
    ifetch(ag(3), x, op);
    ifetch(ag(4), x, op);
    maint(0, x, x, 0, "flush of a line in S");
    expect_uncached(x, "flush of a line in S");
    maint(0, ln(1303), ln(1303), 0, "flush of a line nobody holds");

    // invalidate by address: the dirty data is dropped
    x = ln(1304);
    g = env.chk.get(line_index(x));
    store(ag(0), x, op);
    maint(1, x, x, 0, "invalidate of a line in M");
    expect_uncached(x, "invalidate of a line in M");
    expect_in_memory(x, g, "invalidate of a line in M");
    env.chk.put(line_index(x), g);
    load(ag(6), x, op);
    expect_op(op, "DATA_E", CS_E, "GETS after an invalidate");
    x = ln(1305);
    ifetch(ag(2), x, op);
    ifetch(ag(3), x, op);
    maint(1, x, x, 0, "invalidate of a line in S");
    expect_uncached(x, "invalidate of a line in S");

    // flush by range over three directory blocks, lines outside it untouched
    fill_mix(1320, 40, old);
    load(ag(9), ln(1319), op);
    load(ag(9), ln(1360), op);
    maint(0, ln(1321), ln(1358), 1, "range flush");
    for (int i = 1321; i <= 1358; i++) begin
      expect_uncached(ln(i), "range flush");
      expect_in_memory(ln(i), env.chk.get(line_index(ln(i))), "range flush");
    end
    expect_state(ag(9), ln(1319), CS_E, "line below the range");
    expect_state(ag(9), ln(1360), CS_E, "line above the range");
    expect_state(ag(0), ln(1320), CS_M, "line below the range");

    // invalidate by range: lines held in M go back to what memory held
    // before the store, the others keep their last value
    old.delete();
    fill_mix(1400, 40, old);
    for (int i = 1400; i < 1440; i++) begin
      bit dirty;
      dirty = 0;
      foreach (env.ag[a]) if (env.ag[a].state(ln(i)) == CS_M) dirty = 1;
      if (!dirty) old[i] = env.chk.get(line_index(ln(i)));
    end
    maint(1, ln(1400), ln(1439), 1, "range invalidate");
    for (int i = 1400; i < 1440; i++) begin
      expect_uncached(ln(i), "range invalidate");
      expect_in_memory(ln(i), old[i], "range invalidate");
      env.chk.put(line_index(ln(i)), old[i]);
    end
    for (int i = 1400; i < 1440; i += 3) begin
      load(ag(10), ln(i), op);
      expect_op(op, "DATA_E", CS_E, "GETS after a range invalidate");
    end

    // range flush while other lines carry random traffic
    fill_mix(1500, 20, old);
    gen_ops(r, 40, 3000, 24, 3100, 20, 40, MIX_DEFAULT, ops);
    maint(0, ln(1500), ln(1519), 1, "range flush under traffic");
    for (int i = 1500; i < 1520; i++) begin
      expect_uncached(ln(i), "range flush under traffic");
      expect_in_memory(ln(i), env.chk.get(line_index(ln(i))), "range flush under traffic");
    end
    wait_all(ops, 1_000_000);
    expect_status(0, bit_of(ERR_TIMEOUT), "flush and invalidate");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------
  task bad_request(int agent, line_addr_t x);
    hn_op op;
    op = mk(AOP_LOAD, agent, x);
    do_op(op);
    expect_that(op.done && op.error, "request to a bad address answered with ERROR");
  endtask

  task test_irq();
    hn_op op;
    line_addr_t bad;
    line_addr_t x;
    logic [31:0] v;
    logic [31:0] f;
    bring_up();
    bad = cfg.line_of(lidx_t'(cfg.dir_blocks) * 16 + 5);
    apb_write(REG_ERR_IRQ_EN, 0);
    clear_log();
    wait_irq(0, "nothing logged, nothing enabled");
    mark_counts();

    // logged while disabled: no interrupt until enabled
    bad_request(ag(0), bad);
    expect_status(bit_of(ERR_PROTOCOL), bit_of(ERR_PROTOCOL), "bad address");
    hold_irq(0, 20, "protocol error with its interrupt disabled");
    apb_write(REG_ERR_IRQ_EN, bit_of(ERR_POISON));
    hold_irq(0, 20, "another type enabled");
    apb_write(REG_ERR_IRQ_EN, bit_of(ERR_PROTOCOL) | bit_of(ERR_POISON));
    wait_irq(1, "enabling a type whose status is set");

    // write one to clear, zero changes nothing
    apb_write(REG_ERR_STATUS, 0);
    expect_status(bit_of(ERR_PROTOCOL), bit_of(ERR_PROTOCOL), "ERR_STATUS written with zero");
    hold_irq(1, 10, "ERR_STATUS written with zero");
    apb_write(REG_ERR_STATUS, bit_of(ERR_PROTOCOL));
    expect_status(0, 0, "ERR_STATUS written with one");
    wait_irq(0, "status cleared");

    // an error of an enabled type raises it
    bad_request(ag(1), bad);
    wait_irq(1, "protocol error with its interrupt enabled");
    apb_write(REG_ERR_IRQ_EN, bit_of(ERR_POISON));
    wait_irq(0, "its enable cleared");
    expect_status(bit_of(ERR_PROTOCOL), bit_of(ERR_PROTOCOL), "enable cleared, status kept");
    apb_write(REG_ERR_IRQ_EN, bit_of(ERR_PROTOCOL) | bit_of(ERR_POISON) | bit_of(ERR_CORRECTED));
    wait_irq(1, "enabled again");

    // two types pending: clearing one keeps it up
    x = ln(1600);
    env.poison_line(x);
    load(ag(2), x, op);
    expect_that(op.poison, "poisoned line delivered as poisoned");
    expect_status(bit_of(ERR_PROTOCOL) | bit_of(ERR_POISON), bit_of(ERR_PROTOCOL) | bit_of(
                  ERR_POISON), "protocol and poison");
    apb_write(REG_ERR_STATUS, bit_of(ERR_PROTOCOL));
    hold_irq(1, 10, "poison still pending");
    apb_write(REG_ERR_STATUS, bit_of(ERR_POISON));
    wait_irq(0, "both cleared");

    // corrected error from a directory block read from memory
    x = ln(1620);
    env.flip_bits(beat_addr(entry_addr(x)), entry_mask(x, 3, -1));
    load(ag(3), x, op);
    expect_op(op, "DATA_E", CS_E, "GETS after a corrected fill");
    wait_irq(1, "corrected error enabled");
    apb_write(REG_ERR_STATUS, ERR_ALL);
    wait_irq(0, "every status bit cleared");

    // first error kept, overflow on the next
    clear_log();
    apb_read(REG_ERR_FIRST, f);
    expect_that((f & (ERR_FIRST_VALID | ERR_FIRST_OVERFLOW)) == 0, $sformatf(
                "ERR_FIRST %h after clearing", f));
    bad_request(ag(4), bad);
    expect_first(ERR_PROTOCOL, bad, 1, "first error of a cleared log");
    x = ln(1601);
    env.poison_line(x);
    load(ag(4), x, op);
    expect_first(ERR_PROTOCOL, bad, 1, "a later error does not replace the first");
    apb_read(REG_ERR_FIRST, f);
    expect_that((f & ERR_FIRST_OVERFLOW) != 0, $sformatf("ERR_FIRST %h shows no overflow", f));
    apb_write(REG_ERR_FIRST, ERR_FIRST_VALID);
    apb_read(REG_ERR_FIRST, f);
    expect_that((f & (ERR_FIRST_VALID | ERR_FIRST_OVERFLOW)) == 0, $sformatf(
                "ERR_FIRST %h after writing one to VALID", f));
    x = ln(1602);
    env.poison_line(x);
    load(ag(5), x, op);
    expect_first(ERR_POISON, x, 1, "first error after the log was cleared again");
    expect_count(ERR_PROTOCOL, 3, 3, "three bad requests");
    expect_count(ERR_POISON, 3, 6, "three poisoned reads");
    expect_count(ERR_CORRECTED, 1, 1, "one corrected fill");
    apb_write(REG_ERR_STATUS, ERR_ALL);
    wait_irq(0, "status cleared at the end");
    apb_read(REG_ERR_IRQ_EN, v);
    expect_that(v == (bit_of(ERR_PROTOCOL) | bit_of(ERR_POISON) | bit_of(ERR_CORRECTED)), $sformatf(
                "ERR_IRQ_EN reads %h", v));
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Tracker timeout
  // ---------------------------------------------------------------------
  task test_timeout();
    hn_op op;
    line_addr_t x;
    line_addr_t y;
    int d;
    longint t0;
    longint counted;
    longint replied;
    bring_up();
    cfg.watchdog = OWNER_REPLY_DELAY * 2;

    // timeouts off: a late owner reply logs nothing
    apb_write(REG_TIMEOUT, 0);
    y = ln(1501);
    load(ag(0), y, op);
    clear_log();
    mark_counts();
    cfg.out_delay[0] = OWNER_REPLY_DELAY;
    load(ag(1), y, op);
    expect_op(op, "OWNER", CS_S, "GETS to P with a late owner reply");
    wait_idle();
    cfg.out_delay[0] = 0;
    expect_count(ERR_TIMEOUT, 0, 0, "late owner reply with timeouts off");

    // the smallest timeout: logged once with the address, the request
    // still completes and resolves
    x = ln(1500);
    load(ag(0), x, op);
    apb_write(REG_TIMEOUT, 1);
    clear_log();
    mark_counts();
    cfg.out_delay[0] = OWNER_REPLY_DELAY;
    env.rsp_in_log.delete();
    env.rsp_in_log_t.delete();
    env.log_inbound = 1;
    op = mk(AOP_LOAD, ag(1), x);
    env.push(op);
    t0 = env.now;

    // The requester has its data from the owner long before the owner's
    // reply reaches the home, so the count is read back to back until it
    // rises rather than until the request is done
    counted = -1;
    while (counted < 0 && env.now - t0 < OWNER_REPLY_DELAY) begin
      count_since(ERR_TIMEOUT, d);
      if (d > 0) counted = env.now - t0;
    end
    wait_op(op);
    expect_op(op, "OWNER", CS_S, "GETS to P with a late owner reply");
    wait_idle();
    env.log_inbound = 0;

    // owner reply at the home
    replied = -1;
    foreach (env.rsp_in_log[i]) begin
      if (replied < 0 && int'(env.rsp_in_log[i].src) == ag(0)) replied = env.rsp_in_log_t[i] - t0;
    end
    expect_that(replied >= 0, "the late owner reply reached the home");
    expect_that(counted >= 0 && counted < replied, $sformatf(
                "timeout counted %0d cycles after the request, the owner replied after %0d",
                counted,
                replied
                ));
    $display("METRIC timeout_requester_done=%0d", op.t_done - t0);
    $display("METRIC timeout_counted=%0d", counted);
    $display("METRIC timeout_owner_reply=%0d", replied);
    $display("METRIC timeout_completion_bound=%0d", cfg.watchdog);
    cfg.out_delay[0] = 0;
    expect_count(ERR_TIMEOUT, 1, 1, "late owner reply");
    expect_status(bit_of(ERR_TIMEOUT), bit_of(ERR_TIMEOUT), "late owner reply");
    expect_first(ERR_TIMEOUT, x, 1, "late owner reply");
    expect_state(ag(0), x, CS_S, "the owner keeps S");
    load(ag(2), x, op);
    expect_op(op, "DATA_S", CS_S, "GETS after the late reply resolved the line");
    apb_write(REG_TIMEOUT, 0);
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "ecc_single": test_ecc_single();
      "ecc_double": test_ecc_double();
      "ecc_neighbour": test_ecc_neighbour();
      "poison": test_poison();
      "scrub": test_scrub();
      "flush": test_flush();
      "irq": test_irq();
      "timeout": test_timeout();
      default: ;
    endcase
  endtask
endclass
