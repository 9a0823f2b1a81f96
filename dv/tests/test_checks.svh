// Retry and grant order, atomics through recovery, error counting and
// maintenance with a hashed slice
class hn_test_checks extends hn_test_errors;
  localparam int GRANT_READ_LATENCY = 3000;
  localparam int RETRY_BOUND = 500;
  localparam int GRANT_HOLD = 64;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"grant_before_retry", "atomic_recovery", "err_count", "maint_hash"};
  endfunction

  // ---------------------------------------------------------------------
  // A CRD_GRANT that reaches the agent before its RETRY
  // ---------------------------------------------------------------------
  task test_grant_before_retry();
    hn_op fill[$];
    hn_op op;
    hn_agent a;
    int class0;
    longint base;
    longint t0;
    bring_up();
    clear_log();
    env.mem.rd_lat_min = GRANT_READ_LATENCY;
    env.mem.rd_lat_max = GRANT_READ_LATENCY;

    // every class-0 tracker on a slow read
    class0 = cfg.trackers - RESV_WB_DEFAULT - RESV_C1_DEFAULT - RESV_C2_DEFAULT;
    base = env.n_req_hs;
    for (int k = 0; k < class0; k++) begin
      hn_op f;
      f = mk(AOP_LOAD, 1 + k % (cfg.agents - 1), ln(3000 + k));
      env.push(f);
      fill.push_back(f);
    end
    t0 = env.now;
    while (env.n_req_hs - base < class0 && env.now - t0 < RETRY_BOUND) @(posedge vif.clk);
    wait_cycles(16);
    expect_that(env.n_req_hs - base == class0, $sformatf(
                "%0d of %0d class-0 requests handed over", env.n_req_hs - base, class0));
    expect_that(env.total_retries() == 0, $sformatf(
                "%0d class-0 requests retried while filling the trackers", env.total_retries()));

    // agent 0 keeps its RETRY back until the grant is in
    a = env.ag[0];
    a.hold_retry = 1;
    op = mk(AOP_LOAD, 0, ln(3500));
    env.push(op);
    t0 = env.now;
    while (a.held_rsp.size() == 0 && env.now - t0 < RETRY_BOUND) @(posedge vif.clk);
    expect_that(a.held_rsp.size() == 1, "agent 0 holds the RETRY of its GETS");
    t0 = env.now;
    while (a.n_grant_kept == 0 && env.now - t0 < 2 * GRANT_READ_LATENCY) @(posedge vif.clk);
    expect_that(a.n_grant_kept == 1, "agent 0 got its CRD_GRANT before it saw the RETRY");
    wait_cycles(GRANT_HOLD);
    expect_that(!op.done, "the GETS waits for its RETRY before it is resent");
    a.hold_retry = 0;
    wait_op(op);
    expect_op(op, "DATA_E", CS_E, "GETS resent with a grant kept from before its RETRY");
    expect_that(op.retries == 1, $sformatf("GETS retried %0d times, want 1", op.retries));
    wait_ops(fill);
    wait_idle();
    check_no_error_logged("grant before its RETRY");
    finish_test();
  endtask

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
    int way;
    int row;
    int base;
    int b0;
    int b1;
    bit ok;
    x = bl(blk, 0);
    store(owner, x, op);
    wait_idle();
    locate_entry(mk(AOP_LOAD, ag(5), bl(blk, 1)), way, row, ok);
    if (!ok) return;
    clear_log();
    mark_counts();
    base = slot_of(0) * ENTRY_CW_W;
    b0   = int'(r.below(ENTRY_CW_W));
    b1   = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
    inj.flip_now(KIND_DCD, way, row, base + b0);
    inj.flip_now(KIND_DCD, way, row, base + b1);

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
    expect_count(ERR_UNCORR, 1, 2, what);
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
  // Uncorrectable errors from the tags, the entry words, the data buffer
  // and directory blocks from memory, all at once
  // ---------------------------------------------------------------------
  task test_err_count();
    hn_op ops[$];
    hn_op op;
    hn_rng r;
    line_addr_t entry_line;
    line_addr_t tag_line;
    line_addr_t mem_line;
    line_addr_t buffer_line;
    int way;
    int row;
    int entry_row;
    int chunk;
    int b0;
    int b1;
    int d;
    bit entry_ok;
    bit tag_ok;
    bit mem_ok;
    longint t0;
    r = new(seed * 61 + 47);
    cfg.place_carveout(4096);
    bring_up();
    start_inject();
    hn_model_set_option(HN_OPT_RECOVERY, 1);
    b0 = int'(r.below(ENTRY_CW_W));
    b1 = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;

    // an entry word, a tag copy and a directory block in memory, ready
    entry_line = bl(90, 0);
    store(ag(0), entry_line, op);
    load(ag(3), bl(100, 0), op);
    locate_tag(mk(AOP_LOAD, ag(3), bl(100 + longint'(cfg.sets), 0)), row, chunk, tag_ok);
    tag_line = bl(100 + longint'(cfg.sets), 1);
    mem_line = bl(110, 5);
    store(ag(0), mem_line, op);
    evict_block(110, ag(1), mem_ok);
    buffer_line = ln(1800);
    store(ag(6), buffer_line, op);
    locate_entry(mk(AOP_LOAD, ag(1), bl(90, 1)), way, entry_row, entry_ok);
    wait_idle();
    expect_that(entry_ok && tag_ok && mem_ok, "every error site was found");
    if (!(entry_ok && tag_ok && mem_ok)) begin
      finish_test();
      return;
    end

    clear_log();
    mark_counts();
    inj.flip_now(KIND_DCD, way, entry_row, slot_of(0) * ENTRY_CW_W + b0);
    inj.flip_now(KIND_DCD, way, entry_row, slot_of(0) * ENTRY_CW_W + b1);
    inj.flip_now(KIND_TAG, 0, row, chunk * TAG_CW_W + b0 % TAG_CW_W);
    inj.flip_now(KIND_TAG, 0, row, chunk * TAG_CW_W + (b0 + 1) % TAG_CW_W);
    env.flip_bits(beat_addr(entry_addr(mem_line)), entry_mask(mem_line, b0, b1));

    // the write-back first, and the other three while its data is flipped
    inj.arm(KIND_DBUF, 0, 1);
    op = mk(AOP_EVICT, ag(6), buffer_line);
    env.push(op);
    ops.push_back(op);
    t0 = env.now;
    while (inj.armed_hit < 0 && env.now - t0 < RETRY_BOUND) @(negedge vif.clk);
    expect_that(inj.armed_hit >= 0, "the write-back reached the data buffer");
    ops.push_back(start(AOP_LOAD, ag(2), entry_line));
    ops.push_back(start(AOP_LOAD, ag(4), tag_line));
    ops.push_back(start(AOP_LOAD, ag(5), mem_line));
    wait_ops(ops);
    wait_idle();
    foreach (ops[i]) expect_that(ops[i].done && !ops[i].error, $sformatf("operation %0d done", i));
    expect_that(env.mem.mem_poison.exists(line_byte_addr(buffer_line)),
                "the write-back beat with the uncorrectable error reached memory poisoned");
    env.chk.poisoned[line_index(buffer_line)] = 1;

    // one count per error, and nothing of any other type
    count_since(ERR_UNCORR, d);
    $display("METRIC err_count_uncorrectable=%0d", d);
    expect_count(ERR_UNCORR, 4, 4, "four uncorrectable errors at once");
    for (int t = 0; t < ERR_TYPES; t++) begin
      if (t != int'(ERR_UNCORR)) expect_count(t, 0, 0, "four uncorrectable errors at once");
    end
    expect_status(bit_of(ERR_UNCORR), bit_of(ERR_UNCORR), "four uncorrectable errors at once");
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
    int way;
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
      locate_entry(mk(AOP_LOAD, ag(2), bl(blk, 1)), way, row, ok);
      if (!ok) continue;
      mark_counts();
      base = slot_of(0) * ENTRY_CW_W;
      b0   = int'(r.below(ENTRY_CW_W));
      b1   = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
      inj.flip_now(KIND_DCD, way, row, base + b0);
      inj.flip_now(KIND_DCD, way, row, base + b1);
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
      expect_uncached(x, "scrub recovery on a hashed slice");
      expect_in_memory(x, g, "scrub recovery on a hashed slice");
      load(ag(3), x, op);
      expect_op(op, "DATA_E", CS_E, "GETS after scrub recovery on a hashed slice");
    end
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "grant_before_retry": test_grant_before_retry();
      "atomic_recovery": test_atomic_recovery();
      "err_count": test_err_count();
      "maint_hash": test_maint_hash();
      default: ;
    endcase
  endtask
endclass
