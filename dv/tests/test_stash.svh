// Stashing writes: every row of the stashing tables, the refusals, the
// counters and registers, the stashing model's counterexamples, errors,
// reset, and stashing writes in random traffic
class hn_test_stash extends hn_test_directed;

  // A stash answer is looked for this long after its write's B
  localparam int STASH_WAIT = 4000;
  // The target takes DATA_STASH late, so that its own request is out
  localparam int TAKE_DELAY = 300;
  // Forwards and answers held back in the agents
  localparam int FWD_HOLD = 600;
  localparam int REPLY_HOLD = 200;
  localparam int REPLY_HOLD_LONG = 3000;

  // Write strobes of a partial write: beat 0 only, some bytes of it
  localparam logic [STRB_W-1:0] PART_STRB = 32'h0F0F_F00F;

  // Timeout record of a stash tracker
  localparam int TOP_IO_WR_FULL = 8;
  localparam int TOP_IO_WR_PART = 9;
  localparam int PHASE_STASH = 14;
  localparam int TIMEOUT_KIND = 6;
  localparam int TIMEOUT_UNITS = 2;
  localparam int RECORD_BOUND = (TIMEOUT_UNITS + 1) * 256 + 64;
  localparam logic [31:0] ERR_ALL = 32'h7F;
  localparam logic [31:0] ERR_FIRST_VALID = 32'h100;

  // Random traffic
  localparam int RANDOM_OPS = 300;
  localparam int RANDOM_IO = 150;

  // {STASH_MASK_HI, STASH_MASK} as last written
  logic [AGENTS_MAX-1:0] stash_mask_now = '1;

  // Counts the test expects since the last clear
  int exp_kept;
  int exp_dropped;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"stash", "stash_target_pending", "stash_sharer_target",
                        "stash_chained_request", "stash_dropped_then_read", "stash_wstall",
                        "stash_partial_bad_read", "stash_recovery", "stash_reset_mid",
                        "random_stash", "stash_bench"};
  endfunction

  // Agent numbers, folded into a reduced build
  function int ag(int i);
    return i % cfg.agents;
  endfunction

  // ---------------------------------------------------------------------
  // Registers and counters
  // ---------------------------------------------------------------------
  // The model hears of each write once it has taken effect. The writes
  // that follow start a few cycles later, so that their final passes are
  // clearly after it.
  // The upper register is written only in a build that has agents there.
  task stash_regs(bit enable, logic [AGENTS_MAX-1:0] mask);
    logic [AGENTS_MAX-1:0] old_mask;
    old_mask = stash_mask_now;
    apb_write(REG_STASH_CTRL, 32'(enable));
    hn_model_stash_config(env.now, int'(enable), old_mask);
    apb_write(REG_STASH_MASK, mask[31:0]);
    hn_model_stash_config(env.now, int'(enable), {old_mask[63:32], mask[31:0]});
    if (cfg.agents > 32) begin
      apb_write(REG_STASH_MASK_HI, mask[63:32]);
      hn_model_stash_config(env.now, int'(enable), mask);
    end
    stash_mask_now = mask;
    wait_cycles(8);
  endtask

  // Mask bits a build keeps: 16, or one per agent in a larger build
  function logic [AGENTS_MAX-1:0] stash_mask_bits();
    logic [AGENTS_MAX-1:0] bits;
    bits = '0;
    for (int i = 0; i < AGENTS_MAX; i++) bits[i] = (i < 16) || (i < cfg.agents);
    return bits;
  endfunction

  task clear_stash_counts();
    apb_write(REG_STASH_KEPT, 0);
    hn_model_stash_clear(env.now, 0);
    apb_write(REG_STASH_DROPPED, 0);
    hn_model_stash_clear(env.now, 1);
    exp_kept = 0;
    exp_dropped = 0;
  endtask

  // Once the traffic has drained: every hint counted once, the registers
  // equal to the model's counts, and those equal to what the test expects
  // where it knows (below zero: not known)
  task check_stash_counts(int kept, int dropped, string what);
    logic [31:0] k;
    logic [31:0] d;
    wait_idle();
    hn_model_stash_settle(env.now);
    expect_that(hn_model_stash_open() == 0, $sformatf(
                "%s: %0d stashing writes not yet counted", what, hn_model_stash_open()));
    apb_read(REG_STASH_KEPT, k);
    apb_read(REG_STASH_DROPPED, d);
    expect_that(int'(k) == hn_model_stash_kept() && int'(d) == hn_model_stash_dropped(), $sformatf(
                "%s: STASH_KEPT %0d STASH_DROPPED %0d, the model counts %0d and %0d",
                what,
                k,
                d,
                hn_model_stash_kept(),
                hn_model_stash_dropped()
                ));
    if (kept >= 0) begin
      expect_that(hn_model_stash_kept() == kept && hn_model_stash_dropped() == dropped, $sformatf(
                  "%s: the model counts %0d kept and %0d dropped, the case %0d and %0d",
                  what,
                  hn_model_stash_kept(),
                  hn_model_stash_dropped(),
                  kept,
                  dropped
                  ));
    end
  endtask

  // The agents' answers summed, with the reasons for the drops, and how
  // often a kept line met a later forward or was evicted by its holder.
  // The tests give every agent the same keep chance.
  function void report_agent_stashes(string name);
    int kept;
    int dropped;
    int busy;
    int by_chance;
    int no_room;
    int victims;
    int met;
    int evicted;
    kept = 0;
    dropped = 0;
    busy = 0;
    by_chance = 0;
    no_room = 0;
    victims = 0;
    met = 0;
    evicted = 0;
    foreach (env.ag[a]) begin
      kept += env.ag[a].n_stash_kept;
      dropped += env.ag[a].n_stash_dropped;
      busy += env.ag[a].n_stash_busy;
      by_chance += env.ag[a].n_stash_by_chance;
      no_room += env.ag[a].n_stash_no_room;
      victims += env.ag[a].n_stash_victims;
      met += env.ag[a].n_stash_met;
      evicted += env.ag[a].n_stash_evicted;
    end
    $display("METRIC %s_keep_pct=%0d", name, env.ag[0].stash_keep_pct);
    $display("METRIC %s_agent_kept=%0d", name, kept);
    $display("METRIC %s_agent_dropped=%0d", name, dropped);
    $display("METRIC %s_agent_dropped_busy=%0d", name, busy);
    $display("METRIC %s_agent_dropped_by_chance=%0d", name, by_chance);
    $display("METRIC %s_agent_dropped_no_room=%0d", name, no_room);
    $display("METRIC %s_agent_room_evictions=%0d", name, victims);
    $display("METRIC %s_agent_kept_met_forward=%0d", name, met);
    $display("METRIC %s_agent_kept_evicted=%0d", name, evicted);
  endfunction

  task expect_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] want, string what);
    logic [31:0] v;
    apb_read(addr, v);
    expect_that(v == want, $sformatf("%s: register %h reads %h, want %h", what, addr, v, want));
  endtask

  // Reset values, reserved bits, clearing writes and the free offsets
  task check_registers();
    logic [31:0] v;
    logic [AGENTS_MAX-1:0] bits;
    logic [APB_ADDR_W-1:0] free_reg;
    bit err;
    bits = stash_mask_bits();
    expect_reg(REG_STASH_CTRL, 32'h0, "STASH_CTRL after reset");
    expect_reg(REG_STASH_MASK, bits[31:0], "STASH_MASK after reset");
    expect_reg(REG_STASH_MASK_HI, bits[63:32], "STASH_MASK_HI after reset");
    expect_reg(REG_STASH_KEPT, 32'h0, "STASH_KEPT after reset");
    expect_reg(REG_STASH_DROPPED, 32'h0, "STASH_DROPPED after reset");
    apb_write(REG_STASH_CTRL, 32'hFFFF_FFFE);
    expect_reg(REG_STASH_CTRL, 32'h0, "STASH_CTRL reserved bits");
    apb_write(REG_STASH_CTRL, 32'hFFFF_FFFF);
    expect_reg(REG_STASH_CTRL, 32'h1, "STASH_CTRL.ENABLE set");
    apb_write(REG_STASH_CTRL, 32'h0);
    apb_write(REG_STASH_MASK, 32'hABCD_1234);
    expect_reg(REG_STASH_MASK, 32'hABCD_1234 & bits[31:0], "STASH_MASK reserved bits");
    apb_write(REG_STASH_MASK_HI, 32'h5678_9ABC);
    expect_reg(REG_STASH_MASK_HI, 32'h5678_9ABC & bits[63:32], "STASH_MASK_HI reserved bits");
    apb_write(REG_STASH_MASK, 32'hFFFF_FFFF);
    apb_write(REG_STASH_MASK_HI, 32'hFFFF_FFFF);
    apb_write(REG_STASH_KEPT, 32'h1234_5678);
    expect_reg(REG_STASH_KEPT, 32'h0, "STASH_KEPT after a write");
    apb_write(REG_STASH_DROPPED, 32'hFFFF_FFFF);
    expect_reg(REG_STASH_DROPPED, 32'h0, "STASH_DROPPED after a write");
    free_reg = REG_STASH_MASK_HI + APB_ADDR_W'(4);
    apb_xfer(1'b0, free_reg, 32'h0, v, err);
    expect_that(err, $sformatf("read of the free offset %h answered without PSLVERR", free_reg));
  endtask

  // ---------------------------------------------------------------------
  // I/O writes and what became of their stash
  // ---------------------------------------------------------------------
  function hn_io_op stash_write(line_addr_t line, int target, bit full, logic [63:0] seed_v,
                                int id = 1, bit stash = 1);
    hn_io_op op;
    op = new();
    op.write = 1;
    op.id = id;
    op.addr = {line, 6'd0};
    op.beats = full ? 2 : 1;
    for (int k = 0; k < 8; k++) op.wdata[k*64+:64] = mix64(seed_v + 64'(k));
    op.wstrb = full ? '1 : line_strb_t'(PART_STRB);
    op.hint.stash = stash;
    op.hint.target = STASH_TGT_W'(target);
    return op;
  endfunction

  task io_wait(hn_io_op op, string what);
    longint t0;
    t0 = env.now;
    while (!op.done && env.now - t0 < longint'(cfg.watchdog)) @(posedge vif.clk);
    expect_that(op.done && op.resp == AXI_RESP_OKAY, $sformatf(
                "%s: I/O write %h done %0d response %0d", what, op.addr, op.done, op.resp));
  endtask

  task io_do(hn_io_op op, string what);
    env.io.push(op);
    io_wait(op, what);
  endtask

  // The DATA_STASH of line to target that started at t0 or later, once the
  // home has taken its answer; null if none came
  task wait_stash(line_addr_t line, int target, longint t0, string what, output hn_stash_out s);
    longint t1;
    t1 = env.now;
    s  = null;
    while (env.now - t1 < STASH_WAIT) begin
      hn_stash_out x;
      x = env.last_stash(line);
      if (x != null && x.t_first >= t0 && x.replied) begin
        s = x;
        break;
      end
      @(posedge vif.clk);
    end
    expect_that(s != null, $sformatf(
                "%s: no answered DATA_STASH of line %h within %0d cycles", what, line, STASH_WAIT));
    if (s != null) begin
      expect_that(s.target == target, $sformatf(
                  "%s: DATA_STASH went to agent %0d, want %0d", what, s.target, target));
    end
  endtask

  // The stash went to target and was kept or dropped. Where a later
  // request has already moved the line on, only the answer is checked.
  task expect_stash_answer(line_addr_t line, int target, longint t0, bit kept, string what);
    hn_stash_out s;
    wait_stash(line, target, t0, what, s);
    if (s == null) return;
    expect_that(s.kept == kept, $sformatf(
                "%s: the target answered %s, want %s",
                what,
                s.kept ? "STASH_KEPT" : "STASH_DROPPED",
                kept ? "STASH_KEPT" : "STASH_DROPPED"
                ));
  endtask

  // The stash was answered, and the agent holds the line as that answer says
  task expect_stash(line_addr_t line, int target, longint t0, bit kept, string what);
    hn_stash_out s;
    wait_stash(line, target, t0, what, s);
    if (s == null) return;
    expect_stash_answer(line, target, t0, kept, what);
    wait_idle();
    expect_state(target, line, kept ? CS_E : CS_I, what);
    expect_that(hn_model_dir_state(longint'(line)
                ) == int'(kept ? DIR_P : DIR_I) && (!kept || hn_model_dir_owner(longint'(line)
                ) == target), $sformatf(
                "%s: the model's entry is state %0d owner %0d",
                what,
                hn_model_dir_state(
                    longint'(line)
                ),
                hn_model_dir_owner(
                    longint'(line)
                )
                ));
  endtask

  // No DATA_STASH of line since t0, once everything has drained, and
  // optionally no copy anywhere
  task expect_no_stash(line_addr_t line, longint t0, string what, bit uncached = 1);
    hn_stash_out x;
    wait_idle();
    x = env.last_stash(line);
    expect_that(x == null || x.t_first < t0, $sformatf(
                "%s: DATA_STASH of line %h sent at cycle %0d", what, line, x == null ? 0 : x.t_first
                ));
    if (uncached) foreach (env.ag[a]) expect_state(a, line, CS_I, what);
  endtask

  // Memory holds the line's last value unless an agent holds it dirty
  task expect_memory(line_addr_t line, string what);
    bit dirty;
    line_data_t m;
    wait_idle();
    dirty = 0;
    foreach (env.ag[a]) begin
      cstate_e cs;
      cs = env.ag[a].state(line);
      if (cs == CS_M || cs == CS_EVICT_M) dirty = 1;
    end
    if (dirty || env.chk.poisoned.exists(line_index(line))) return;
    m = env.mem.read_line(line_byte_addr(line));
    expect_that(
        m == env.chk.get(line_index(line)), $sformatf(
        "%s: memory of line %h\n  got  %h\n  want %h", what, line, m, env.chk.get(line_index(line))
        ));
  endtask

  // ---------------------------------------------------------------------
  // test_stash: every row, the refusals, poison, registers and phase 14
  // ---------------------------------------------------------------------

  // One stashing write to a line in I, S, P clean or P dirty (state 0 to
  // 3), naming a third agent or the holder itself
  task stash_row(int state, bit full, bit own, bit kept, longint idx);
    line_addr_t x;
    hn_op op;
    int holder;
    int other;
    int target;
    int reader;
    longint t0;
    string what;
    holder = ag(1);
    other = ag(2);
    reader = ag(0);
    target = own ? holder : ag(3);
    x = ln(idx);
    what = $sformatf(
        "%s write to %s, stash to %s, %s",
        full ? "full" : "partial",
        state == 0 ? "I" : state == 1 ? "S" : state == 2 ? "P clean" : "P dirty",
        own ? "the holder" : "another agent",
        kept ? "kept" : "dropped"
    );
    case (state)
      1: begin
        ifetch(holder, x, op);
        ifetch(other, x, op);
      end
      2: load(holder, x, op);
      3: store(holder, x, op);
      default: ;
    endcase
    env.ag[target].stash_force = int'(kept);
    t0 = env.now;
    io_do(stash_write(x, target, full, 64'(idx) << 8), what);
    expect_stash(x, target, t0, kept, what);
    if (holder != target) expect_state(holder, x, CS_I, what);
    if (other != target) expect_state(other, x, CS_I, what);
    expect_memory(x, what);
    if (kept) exp_kept++;
    else exp_dropped++;
    env.ag[target].stash_force = -1;

    // the next reader: a forward to the target after a keep, memory after
    // a drop
    load(reader, x, op);
    expect_op(op, kept ? "OWNER" : "DATA_E", kept ? CS_S : CS_E, {what, ", then a GETS"});
  endtask

  // A refused hint: the write as without it, one drop
  task refused_write(line_addr_t x, int target, bit full, string what);
    longint t0;
    t0 = env.now;
    io_do(stash_write(x, target, full, 64'(x)), what);
    expect_no_stash(x, t0, what);
    expect_memory(x, what);
    exp_dropped++;
  endtask

  // A stash whose answer is held: its tracker's timeout record names phase
  // 14 and the write's operation
  task stash_timeout(line_addr_t x, bit full, string what);
    logic [31:0] v;
    logic [31:0] base;
    logic [31:0] info;
    logic [31:0] lo;
    logic [31:0] hi;
    longint t0;
    hn_stash_out s;
    int target;
    int op_code;
    target  = ag(3);
    op_code = full ? TOP_IO_WR_FULL : TOP_IO_WR_PART;
    wait_idle();
    apb_write(REG_TIMEOUT, 0);
    apb_write(REG_ERR_STATUS, ERR_ALL);
    apb_write(REG_ERR_FIRST, ERR_FIRST_VALID);
    apb_write(REG_ERR_LOST, 0);
    apb_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * TIMEOUT_KIND), base);
    apb_write(REG_TIMEOUT, TIMEOUT_UNITS);
    env.ag[target].stash_force = 1;
    env.ag[target].stash_reply_delay = REPLY_HOLD_LONG;
    t0 = env.now;
    io_do(stash_write(x, target, full, 64'(x) + 64'h77), what);
    do begin
      wait_cycles(8);
      apb_read(REG_ERR_FIRST, v);
    end while ((v & ERR_FIRST_VALID) == 0 && env.now - t0 < RECORD_BOUND);
    expect_that(v == (ERR_FIRST_VALID | 32'(TIMEOUT_KIND)), $sformatf(
                "%s: ERR_FIRST %h, want a TIMEOUT record within %0d cycles", what, v, RECORD_BOUND
                ));
    s = env.last_stash(x);
    expect_that(s != null && s.t_first >= t0 && !s.replied, $sformatf(
                "%s: DATA_STASH sent and its answer still held", what));
    apb_read(REG_ERR_INFO, info);
    expect_that(
        info[15:12] == 4'(op_code) && info[11:8] == 4'(PHASE_STASH) && info[7:6] == 2'b00 &&
                    (s == null || int'(info[5:0]) == s.trk),
        $sformatf(
        "%s: ERR_INFO %h (operation %0d, phase %0d, tracker %0d), want operation %0d phase %0d tracker %0d",
        what,
        info,
        info[15:12],
        info[11:8],
        info[5:0],
        op_code,
        PHASE_STASH,
        s == null ? -1 : s.trk
        ));
    apb_read(REG_ERR_ADDR_LO, lo);
    apb_read(REG_ERR_ADDR_HI, hi);
    expect_that({hi, lo} == 64'(x), $sformatf("%s: ERR_ADDR %h, want %h", what, {hi, lo}, x));
    apb_write(REG_TIMEOUT, 0);
    wait_idle();
    env.ag[target].stash_reply_delay = 0;
    env.ag[target].stash_force = -1;
    apb_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * TIMEOUT_KIND), v);
    expect_that(v - base == 1, $sformatf("%s: TIMEOUT count went up by %0d, want 1", what, v - base
                ));
    apb_read(REG_ERR_STATUS, v);
    expect_that(v == (32'(1) << TIMEOUT_KIND), $sformatf(
                "%s: ERR_STATUS %h, want the TIMEOUT bit alone", what, v));
    apb_read(REG_ERR_LOST, v);
    expect_that(v == 0, $sformatf("%s: ERR_LOST %0d", what, v));
    apb_write(REG_ERR_STATUS, ERR_ALL);
    apb_write(REG_ERR_FIRST, ERR_FIRST_VALID);
    exp_kept++;
  endtask

  task test_stash();
    hn_op op;
    hn_io_op io;
    line_addr_t x;
    longint idx;
    longint t0;
    int target;
    bring_up();
    check_registers();
    clear_stash_counts();

    // stashing disabled after reset
    refused_write(ln(4000), ag(3), 1, "stashing disabled");
    refused_write(ln(4001), ag(3), 0, "stashing disabled, partial write");
    stash_regs(1, '1);

    // every row, alternating keeps and drops
    idx = 4010;
    for (int state = 0; state < 4; state++) begin
      for (int full = 0; full < 2; full++) begin
        for (int own = 0; own < 2; own++) begin
          if (state == 0 && own == 1) continue;
          stash_row(state, full[0], own[0], (idx % 3) != 2, idx);
          idx++;
        end
      end
    end
    check_stash_counts(exp_kept, exp_dropped, "every row");

    // refusals: a masked target, targets beyond the build, and STASH clear
    target = ag(3);
    stash_regs(1, AGENTS_MAX'('1) & ~(AGENTS_MAX'(1) << target));
    refused_write(ln(4040), target, 1, "target masked");
    refused_write(ln(4041), target, 0, "target masked, partial write");
    t0 = env.now;
    env.ag[ag(2)].stash_force = 1;
    io_do(stash_write(ln(4042), ag(2), 1, 64'h4042), "another target while one is masked");
    expect_stash(ln(4042), ag(2), t0, 1, "another target while one is masked");
    env.ag[ag(2)].stash_force = -1;
    exp_kept++;
    stash_regs(1, '1);
    refused_write(ln(4043), cfg.agents, 1, "target just beyond the build");
    refused_write(ln(4044), 63, 0, "target 63");
    t0 = env.now;
    io_do(stash_write(ln(4045), ag(2), 1, 64'h4045, 1, 0), "TARGET without STASH");
    expect_no_stash(ln(4045), t0, "TARGET without STASH");
    check_stash_counts(exp_kept, exp_dropped, "refusals");

    // a partial write merged over dirty data with a poisoned beat: no
    // DATA_STASH, one drop, and memory answers the next reader
    x = ln(4050);
    store(ag(1), x, op);
    env.chk.poisoned[line_index(x)] = 1;
    env.ag[ag(1)].poison_wb_beat = 1;
    t0 = env.now;
    io_do(stash_write(x, ag(3), 0, 64'h4050), "partial write over poisoned dirty data");
    expect_no_stash(x, t0, "partial write over poisoned dirty data");
    exp_dropped++;
    expect_that(env.mem.mem_poison.exists(line_byte_addr(x) + 32),
                "the merged line reached memory with its poisoned beat");
    load(ag(0), x, op);
    expect_op(op, "DATA_E", CS_E, "GETS after the poisoned line's stash was cancelled");
    expect_that(op.poison, "the poisoned line is read from memory as poisoned");

    // a full write over poisoned dirty data discards it and stashes, and
    // memory gets the written line without poison
    x = ln(4051);
    store(ag(1), x, op);
    env.ag[ag(1)].poison_wb_beat = 0;
    env.ag[ag(3)].stash_force = 1;
    t0 = env.now;
    io_do(stash_write(x, ag(3), 1, 64'h4051), "full write over poisoned dirty data");
    expect_stash(x, ag(3), t0, 1, "full write over poisoned dirty data");
    expect_memory(x, "full write over poisoned dirty data");
    expect_that(!env.mem.mem_poison.exists(line_byte_addr(x)) &&
                    !env.mem.mem_poison.exists(line_byte_addr(x) + 32),
                "the full write reached memory with the owner's poison");
    env.ag[ag(3)].stash_force = -1;
    exp_kept++;
    check_stash_counts(exp_kept, exp_dropped, "poisoned owner data");

    // registers written while a stash is in flight: the stash goes on, a
    // later write uses the new value
    x = ln(4060);
    env.ag[ag(3)].stash_force = 1;
    env.ag[ag(3)].stash_reply_delay = REPLY_HOLD;
    t0 = env.now;
    io_do(stash_write(x, ag(3), 1, 64'h4060), "stash in flight while stashing is disabled");
    while (env.last_stash(x) == null && env.now - t0 < STASH_WAIT) @(posedge vif.clk);
    stash_regs(0, '1);
    expect_stash(x, ag(3), t0, 1, "stash in flight while stashing is disabled");
    exp_kept++;
    env.ag[ag(3)].stash_reply_delay = 0;
    refused_write(ln(4061), ag(3), 1, "write after stashing was disabled");
    stash_regs(1, '1);
    env.ag[ag(3)].stash_force = -1;
    check_stash_counts(exp_kept, exp_dropped, "registers written with a stash in flight");

    // timeout phase 14, full and partial writes
    stash_timeout(ln(4070), 1, "stash answer held, full write");
    stash_timeout(ln(4071), 0, "stash answer held, partial write");
    check_stash_counts(exp_kept, exp_dropped, "stash answers held");

    // a write to either counter clears it
    apb_write(REG_STASH_KEPT, 32'h1);
    hn_model_stash_clear(env.now, 0);
    expect_reg(REG_STASH_KEPT, 32'h0, "STASH_KEPT cleared");
    expect_reg(REG_STASH_DROPPED, 32'(exp_dropped), "STASH_DROPPED kept its count");
    apb_write(REG_STASH_DROPPED, 32'h0);
    hn_model_stash_clear(env.now, 1);
    exp_kept = 0;
    exp_dropped = 0;
    check_stash_counts(0, 0, "counters cleared");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Model finding 5: the target has a request for the line outstanding
  // ---------------------------------------------------------------------

  // The target's request is sent once the write's B shows that the write
  // was served first; the target takes DATA_STASH late, so its request is
  // outstanding then, and must be dropped
  task pending_request(aop_e kind, longint idx, string how, cstate_e cs, string what);
    line_addr_t x;
    hn_op op;
    hn_stash_in got;
    int b;
    longint t0;
    b = ag(1);
    x = ln(idx);
    env.ag[b].stash_force = 1;
    env.ag[b].stash_take_delay = TAKE_DELAY;
    t0 = env.now;
    io_do(stash_write(x, b, 1, 64'(idx)), what);
    op = start(kind, b, x);
    wait_op(op);
    expect_op(op, how, cs, what);
    expect_stash_answer(x, b, t0, 0, what);
    got = env.ag[b].stash_of(x);
    expect_that(got != null && got.why == "request outstanding", $sformatf(
                "%s: the target dropped for %s, want its request outstanding",
                what,
                got == null ? "nothing" : got.why
                ));
    env.ag[b].stash_take_delay = 0;
    env.ag[b].stash_force = -1;
    expect_memory(x, what);
    exp_dropped++;
  endtask

  // The target's eviction is held in its queue while the write recalls the
  // line from it; DATA_STASH must then be dropped and the eviction gets
  // WB_ACK as from a non-owner
  task pending_eviction(bit dirty, longint idx, string what);
    line_addr_t x;
    hn_op op;
    hn_op ev;
    hn_stash_in got;
    hn_stash_out s;
    int b;
    longint t0;
    b = ag(1);
    x = ln(idx);
    if (dirty) store(b, x, op);
    else load(b, x, op);
    env.ag[b].stash_force = 1;
    env.ag[b].hold_req = 1;
    ev = start(AOP_EVICT, b, x);
    wait_cycles(4);
    expect_that(env.ag[b].busy.exists(x), $sformatf("%s: the eviction is outstanding", what));
    t0 = env.now;
    io_do(stash_write(x, b, dirty ? 1'b0 : 1'b1, 64'(idx)), what);
    wait_stash(x, b, t0, what, s);
    expect_that(s == null || !s.kept, $sformatf("%s: the target kept the stash", what));
    env.ag[b].hold_req = 0;
    wait_op(ev);
    expect_op(ev, "WB_ACK", CS_I, {what, ": the eviction"});
    got = env.ag[b].stash_of(x);
    expect_that(got != null && got.why == "request outstanding", $sformatf(
                "%s: the target dropped for %s, want its eviction outstanding",
                what,
                got == null ? "nothing" : got.why
                ));
    env.ag[b].stash_force = -1;
    expect_memory(x, what);
    exp_dropped++;
  endtask

  // Every class-0 tracker is busy, so the target's GETS is retried; the
  // memory read for the copy is then let through, and the DATA_STASH meets
  // the retried request
  task pending_retried(string what);
    hn_op fillers[$];
    hn_op op;
    hn_mem_rd rd;
    hn_stash_in got;
    hn_io_op io;
    line_addr_t x;
    longint base;
    longint t0;
    int fill;
    int b;
    b = ag(1);
    fill = cfg.trackers - RESV_WB_DEFAULT - RESV_C1_DEFAULT - RESV_C2_DEFAULT + 1;
    base = 8192;
    warm_blocks(base, fill + 1);
    x = ln(nth_line(base, fill));
    hold_reads();
    env.ag[b].stash_force = 1;
    t0 = env.now;
    io = stash_write(x, b, 0, 64'(x));
    io_do(io, what);
    for (int k = 0; k < fill; k++) begin
      hn_op f;
      f = mk(AOP_LOAD, (b + 1 + k % (cfg.agents - 1)) % cfg.agents, ln(nth_line(base, k)));
      env.push(f);
      fillers.push_back(f);
    end
    wait_cycles(200);
    op = start(AOP_LOAD, b, x);
    while (!(env.ag[b].busy.exists(
        x
    ) && env.ag[b].busy[x].waiting_grant) && env.now - t0 < SETUP_BOUND)
      @(negedge vif.clk);
    expect_that(env.ag[b].busy.exists(x) && env.ag[b].busy[x].waiting_grant, $sformatf(
                "%s: the target's GETS was retried with every class-0 tracker busy", what));

    // the read for the copy alone comes back
    rd = find_read(line_byte_addr(x));
    expect_that(rd != null, $sformatf("%s: the memory read for the copy is held", what));
    if (rd != null) rd.due = env.now;
    expect_stash_answer(x, b, t0, 0, what);
    got = env.ag[b].stash_of(x);
    expect_that(got != null && got.why == "request outstanding" && got.busy_retried, $sformatf(
                "%s: the target dropped for %s (retried %0d), want its retried GETS",
                what,
                got == null ? "nothing" : got.why,
                got == null ? 0 : got.busy_retried
                ));
    release_reads();
    wait_op(op);
    wait_ops(fillers);
    expect_op(op, "DATA_E", CS_E, what);
    expect_that(op.retries == 1, $sformatf("%s: GETS retried %0d times, want once", what, op.retries
                ));
    env.ag[b].stash_force = -1;
    expect_memory(x, what);
    exp_dropped++;
  endtask

  task test_stash_target_pending();
    bring_up();
    stash_regs(1, '1);
    clear_stash_counts();
    pending_request(AOP_LOAD, 4200, "DATA_E", CS_E, "target's GETS queued behind the write");
    pending_request(AOP_STORE, 4201, "DATA_E", CS_M, "target's GETX queued behind the write");
    pending_eviction(0, 4202, "target's EJECT of a line the write recalls");
    pending_eviction(1, 4203, "target's PUTX of a line the write recalls");
    check_stash_counts(exp_kept, exp_dropped, "requests and evictions outstanding");
    pending_retried("target's GETS retried, then resent with a CRD_GRANT");
    check_stash_counts(exp_kept, exp_dropped, "retried request outstanding");
    check_no_error_logged("stashes to targets with requests outstanding");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Model finding 6: the target is a sharer or the owner
  // ---------------------------------------------------------------------

  // The target holds its INV or RECALL back; DATA_STASH must not come
  // before it answers, and a GETX from the other agent then takes the
  // stashed line from the target
  task holder_target(int state, bit full, longint idx, string what);
    line_addr_t x;
    hn_op op;
    hn_stash_out s;
    int a;
    int c;
    longint t0;
    longint t_release;
    a = ag(1);
    c = ag(2);
    x = ln(idx);
    case (state)
      1: begin
        ifetch(a, x, op);
        ifetch(c, x, op);
      end
      2: load(a, x, op);
      default: store(a, x, op);
    endcase
    env.ag[a].stash_force = 1;
    env.ag[a].hold_fwd_op = (state == 1) ? FWD_INV : FWD_RECALL;
    t_release = env.now + FWD_HOLD;
    env.ag[a].hold_fwd_until = t_release;
    t0 = env.now;
    io_do(stash_write(x, a, full, 64'(idx)), what);
    wait_stash(x, a, t0, what, s);
    if (s != null) begin
      expect_that(s.t_first >= t_release, $sformatf(
                  "%s: DATA_STASH at cycle %0d, before the target answered (held until %0d)",
                  what,
                  s.t_first,
                  t_release
                  ));
      expect_that(s.kept, $sformatf("%s: the target kept the stash", what));
    end
    wait_idle();
    expect_state(a, x, CS_E, what);
    expect_state(c, x, CS_I, what);
    env.ag[a].stash_force = -1;
    store(c, x, op);
    expect_op(op, "OWNER", CS_M, {what, ", then a GETX from the other agent"});
    exp_kept++;
  endtask

  task test_stash_sharer_target();
    bring_up();
    stash_regs(1, '1);
    clear_stash_counts();
    holder_target(1, 1, 4300, "target a sharer of S, its INV held");
    holder_target(1, 0, 4301, "target a sharer of S, its INV held, partial write");
    holder_target(2, 1, 4302, "target the clean owner, its RECALL held");
    holder_target(3, 0, 4303, "target the dirty owner, its RECALL held, partial write");
    holder_target(3, 1, 4304, "target the dirty owner, its RECALL held, full write");
    check_stash_counts(exp_kept, exp_dropped, "stashes to holders");
    check_no_error_logged("stashes to holders");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Model finding 7: a request chained behind the stash
  // ---------------------------------------------------------------------
  task chained_read(bit full, bit getx, longint idx, string what);
    line_addr_t x;
    hn_op op;
    hn_io_op io;
    hn_io_op io2;
    hn_stash_out s;
    int a;
    int c;
    longint t0;
    a = ag(1);
    c = ag(3);
    x = ln(idx);
    env.ag[a].stash_force = 1;
    env.ag[a].stash_reply_delay = REPLY_HOLD;
    t0 = env.now;
    io = stash_write(x, a, full, 64'(idx), 5);
    io2 = stash_write(ln(idx + 100), a, 1, 64'(idx) + 64'h100, 5, 0);
    env.io.push(io);
    env.io.push(io2);
    io_wait(io, what);
    op = start(getx ? AOP_STORE : AOP_LOAD, c, x);
    io_wait(io2, {what, ", the next write of the AWID"});
    wait_op(op);
    expect_op(op, "OWNER", getx ? CS_M : CS_S, what);
    wait_stash(x, a, t0, what, s);
    if (s != null) begin
      expect_that(s.kept, $sformatf("%s: the target kept the stash", what));
      expect_that(io.t_done < s.t_reply, $sformatf(
                  "%s: B at cycle %0d, the answer at %0d: B must not wait for it",
                  what,
                  io.t_done,
                  s.t_reply
                  ));
      expect_that(io2.t_done < s.t_reply, $sformatf(
                  "%s: the next write of the AWID done at cycle %0d, the answer at %0d",
                  what,
                  io2.t_done,
                  s.t_reply
                  ));
      expect_that(op.t_done > s.t_reply, $sformatf(
                  "%s: the chained request completed at %0d, before the answer at %0d",
                  what,
                  op.t_done,
                  s.t_reply
                  ));
    end
    expect_state(a, x, getx ? CS_I : CS_S, what);
    env.ag[a].stash_reply_delay = 0;
    env.ag[a].stash_force = -1;
    exp_kept++;
  endtask

  task test_stash_chained_request();
    bring_up();
    stash_regs(1, '1);
    clear_stash_counts();
    chained_read(1, 0, 4400, "GETS chained behind a full stashing write");
    chained_read(0, 0, 4401, "GETS chained behind a partial stashing write");
    chained_read(1, 1, 4402, "GETX chained behind a full stashing write");
    check_stash_counts(exp_kept, exp_dropped, "chained requests");
    check_no_error_logged("chained requests");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Model finding 8: a drop, then a read
  // ---------------------------------------------------------------------
  task test_stash_dropped_then_read();
    line_addr_t x;
    hn_op op;
    int a;
    int c;
    int o;
    longint t0;
    bring_up();
    stash_regs(1, '1);
    clear_stash_counts();
    a = ag(1);
    o = ag(2);
    c = ag(3);

    // the target drops after a delay; the reader chained behind gets the
    // written line from memory, and no forward goes to the target
    x = ln(4500);
    env.ag[a].stash_force = 0;
    env.ag[a].stash_reply_delay = REPLY_HOLD;
    t0 = env.now;
    io_do(stash_write(x, a, 1, 64'h4500), "drop after a delay");
    op = start(AOP_LOAD, c, x);
    wait_op(op);
    expect_op(op, "DATA_E", CS_E, "GETS chained behind a dropped stash");
    expect_stash_answer(x, a, t0, 0, "drop after a delay");
    exp_dropped++;
    env.ag[a].stash_reply_delay = 0;

    // the same with a partial write
    x = ln(4501);
    env.ag[a].stash_reply_delay = REPLY_HOLD;
    t0 = env.now;
    io_do(stash_write(x, a, 0, 64'h4501), "partial write, drop after a delay");
    op = start(AOP_STORE, c, x);
    wait_op(op);
    expect_op(op, "DATA_E", CS_M, "GETX chained behind a dropped stash");
    expect_stash_answer(x, a, t0, 0, "partial write, drop after a delay");
    exp_dropped++;
    env.ag[a].stash_reply_delay = 0;
    env.ag[a].stash_force = -1;

    // the drop comes from a poisoned slot: the owner's data has a poisoned
    // beat the partial write does not cover
    x = ln(4502);
    store(o, x, op);
    env.chk.poisoned[line_index(x)] = 1;
    env.ag[o].poison_wb_beat = 1;
    t0 = env.now;
    io_do(stash_write(x, a, 0, 64'h4502), "stash cancelled on poisoned owner data");
    op = start(AOP_LOAD, c, x);
    wait_op(op);
    expect_op(op, "DATA_E", CS_E, "GETS after a stash cancelled on poisoned owner data");
    expect_that(op.poison, "the line is read from memory as poisoned");
    expect_no_stash(x, t0, "stash cancelled on poisoned owner data", 0);
    exp_dropped++;

    // and from a poisoned memory read for the copy
    x = ln(4503);
    env.poison_line(x);
    t0 = env.now;
    io_do(stash_write(x, a, 0, 64'h4503), "stash cancelled on a poisoned memory read");
    op = start(AOP_LOAD, c, x);
    wait_op(op);
    expect_op(op, "DATA_E", CS_E, "GETS after a stash cancelled on a poisoned read");
    expect_no_stash(x, t0, "stash cancelled on a poisoned memory read", 0);
    exp_dropped++;
    check_stash_counts(exp_kept, exp_dropped, "drops, then reads");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Plan finding 16 and model finding 9: the write side held back
  // ---------------------------------------------------------------------
  task stash_traffic(hn_rng r, int count, longint base, int lines, int gap, int stash_pct);
    for (int k = 0; k < count; k++) begin
      hn_io_op op;
      line_addr_t line;
      lidx_t l;
      wait_cycles(r.range(1, gap));
      while (env.io.n_open >= 8) @(posedge vif.clk);
      line = ln(base + longint'(r.below(lines)));
      l = line_index(line);
      op = new();
      op.write = r.pct(60) && !env.chk.io_pend.exists(l);
      op.id = int'(r.below(1 << IO_ID_W));
      op.beats = r.pct(50) ? 2 : 1;
      op.addr = {line, 6'd0};
      if (op.beats == 1 && r.pct(50)) op.addr[5] = 1'b1;
      if (op.write) begin
        op.wdata = {r.next(), r.next(), r.next(), r.next(), r.next(), r.next(), r.next(), r.next()};
        op.wstrb = '0;
        for (int b = 0; b < op.beats; b++) begin
          int pos;
          logic [STRB_W-1:0] sb;
          pos = int'(op.addr[5]) + b;
          sb = r.pct(50) ? '1 : STRB_W'(r.next());
          op.wstrb[pos*STRB_W+:STRB_W] = sb;
        end
        // a few targets beyond the build, and TARGET without STASH
        op.hint.stash  = r.pct(stash_pct);
        op.hint.target = STASH_TGT_W'(r.below(cfg.agents + 2));
      end
      env.io.push(op);
    end
  endtask

  task expect_memory_lines(longint base, int n, string what);
    for (int i = 0; i < n; i++) expect_memory(ln(base + i), what);
  endtask

  task test_stash_wstall();
    hn_op ops[$];
    hn_io_op ios[$];
    hn_rng r;
    int lines;
    longint base;
    r = new(seed * 59 + 41);
    bring_up();
    stash_regs(1, '1);
    clear_stash_counts();
    env.mem.stall_period = 2400;
    env.mem.stall_len = 2000;
    env.mem.b_lat_min = 400;
    env.mem.b_lat_max = 400;
    lines = 16;
    base = 4600;

    // lines in I, S, P clean and P dirty, then a stashing write each at
    // the start of a stall, full and partial, targets keeping and dropping
    // at random and the keepers storing to the line and evicting it at once
    for (int k = 0; k < lines; k++) begin
      hn_op op;
      line_addr_t x;
      x = ln(base + k);
      case (k % 4)
        1: begin
          ifetch(ag(k + 1), x, op);
          ifetch(ag(k + 2), x, op);
        end
        2: load(ag(k + 1), x, op);
        3: store(ag(k + 1), x, op);
        default: ;
      endcase
    end
    foreach (env.ag[a]) begin
      env.ag[a].stash_keep_pct   = 60;
      env.ag[a].stash_evict_kept = (a % 2 == 0);
    end
    while (env.now % 2400 >= 16) @(posedge vif.clk);
    for (int k = 0; k < lines; k++) begin
      hn_io_op io;
      io = stash_write(ln(base + k), ag(k), k % 2 == 0, 64'(base + k) << 4, k % 16);
      env.io.push(io);
      ios.push_back(io);
    end
    // other lines take the trackers in between
    for (int k = 0; k < 4 * lines; k++) begin
      hn_op op;
      op = mk(k % 3 == 0 ? AOP_STORE : AOP_LOAD, ag(k), ln(base + 100 + k));
      env.push(op);
      ops.push_back(op);
    end
    foreach (ios[i]) io_wait(ios[i], "stashing write during a stall");
    wait_all(ops, 200000);
    wait_idle();
    expect_memory_lines(base, lines, "stashing writes during stalls");
    expect_memory_lines(base + 100, 4 * lines, "other lines during stalls");
    expect_that(env.stashes.size() > 0, "stashes were sent during the stalls");

    // random traffic on the same lines, with stashing writes
    foreach (env.ag[a]) env.ag[a].stash_evict_kept = r.pct(50);
    gen_ops(r, 100, base, lines, base + 200, 16, 60, MIX_DEFAULT, ops);
    stash_traffic(r, 120, base, lines, 30, 80);
    wait_all(ops, 2_000_000);
    wait_idle();
    expect_memory_lines(base, lines, "random stashing traffic during stalls");
    check_stash_counts(-1, -1, "stashing writes during stalls");
    report_agent_stashes("stash_wstall");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Plan findings 18 and 22: the memory read for the copy fails
  // ---------------------------------------------------------------------
  task bad_copy_read(bit slverr, longint idx, string what);
    line_addr_t x;
    axi_addr_t a;
    line_data_t old;
    hn_io_op io;
    hn_op op;
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] v;
    longint t0;
    x   = ln(idx);
    a   = line_byte_addr(x);
    old = env.mem.read_line(a);
    apb_write(REG_ERR_STATUS, ERR_ALL);
    apb_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * int'(ERR_POISON)), count_before);
    if (slverr) begin
      env.mem.rd_err_beat[a] = 1;
      env.chk.poisoned[line_index(x)] = 1;
    end else begin
      env.poison_line(x);
    end
    env.ag[ag(2)].stash_force = 1;
    t0 = env.now;
    io = stash_write(x, ag(2), 0, 64'(idx));
    io_do(io, what);
    expect_no_stash(x, t0, what);
    exp_dropped++;
    expect_that(env.mem.read_line(a) == merge_line(old, io.wdata, io.wstrb), $sformatf(
                "%s: memory holds the old bytes with the written ones over them", what));
    expect_that(!env.mem.mem_poison.exists(a) && !env.mem.mem_poison.exists(a + 32), $sformatf(
                "%s: the memory write carries no poison", what));
    apb_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * int'(ERR_POISON)), count_after);
    expect_that(count_after - count_before >= 1 && count_after - count_before <= 2, $sformatf(
                "%s: POISON count went up by %0d, want 1 or 2", what, count_after - count_before));
    apb_read(REG_ERR_STATUS, v);
    expect_that(v == (32'(1) << int'(ERR_POISON)), $sformatf(
                "%s: ERR_STATUS %h, want the POISON bit alone", what, v));
    env.ag[ag(2)].stash_force = -1;

    // once memory answers cleanly again the line is the merged one
    env.mem.rd_err_beat.delete(a);
    env.mem.poison_beat.delete(a);
    env.mem.poison_beat.delete(a + 32);
    env.chk.poisoned.delete(line_index(x));
    load(ag(3), x, op);
    expect_op(op, "DATA_E", CS_E, {what, ", then a GETS"});
    expect_that(!op.poison, $sformatf("%s: the line was left poisoned", what));
  endtask

  task test_stash_partial_bad_read();
    bring_up();
    stash_regs(1, '1);
    clear_stash_counts();
    bad_copy_read(0, 4800, "memory read for the copy poisoned");
    bad_copy_read(1, 4801, "memory read for the copy answered SLVERR");
    check_stash_counts(exp_kept, exp_dropped, "failed reads for the copy");
    apb_write(REG_ERR_STATUS, ERR_ALL);
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // An uncorrectable directory entry met by a stashing write
  // ---------------------------------------------------------------------
  function axi_addr_t entry_addr(line_addr_t x);
    return cfg.dir_base + axi_addr_t'(block_index(x)) * 64 + axi_addr_t'(entry_index(x)) * 4;
  endfunction

  task test_stash_recovery();
    hn_op op;
    hn_rng r;
    logic [31:0] count_before;
    logic [31:0] count_after;
    r = new(seed * 61 + 43);
    cfg.place_carveout(4096);
    bring_up();
    stash_regs(1, '1);
    clear_stash_counts();
    hn_model_set_option(HN_OPT_RECOVERY, 1);
    apb_write(REG_ERR_STATUS, ERR_ALL);
    apb_write(REG_ERR_FIRST, ERR_FIRST_VALID);
    // the same write without a hint first, so that a failure of the
    // recovery itself is told apart from one of the stash
    for (int round = 0; round < 3; round++) begin
      line_addr_t x;
      axi_addr_t e;
      beat_t mask;
      int b0;
      int b1;
      int target;
      bit stash;
      longint t0;
      string what;
      stash = (round != 0);
      what = round == 0 ? "full write without a hint meets an uncorrectable entry" :
          round == 1 ? "full stashing write meets an uncorrectable entry" :
          "partial stashing write meets an uncorrectable entry";
      // a block nobody has touched, so the write's look-up fills it
      x = ln(longint'(300 + round * 7) * 16 + 5);
      e = entry_addr(x);
      b0 = int'(r.below(ENTRY_CW_W));
      b1 = (b0 + 1 + int'(r.below(ENTRY_CW_W - 1))) % ENTRY_CW_W;
      mask = '0;
      mask[int'(e[4:0])*8+b0] = 1'b1;
      mask[int'(e[4:0])*8+b1] = 1'b1;
      apb_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * int'(ERR_UNCORR)), count_before);
      env.flip_bits(e, mask);
      target = ag(1 + round);
      env.ag[target].stash_force = 1;
      t0 = env.now;
      io_do(stash_write(x, target, round != 2, 64'(x), 2 + round, stash), what);
      if (stash) begin
        expect_stash(x, target, t0, 1, what);
        exp_kept++;
      end else begin
        expect_no_stash(x, t0, what);
      end
      env.ag[target].stash_force = -1;
      expect_memory(x, what);
      apb_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * int'(ERR_UNCORR)), count_after);
      expect_that(count_after - count_before == 1, $sformatf(
                  "%s: UNCORR count went up by %0d, want 1", what, count_after - count_before));
      load(ag(0), x, op);
      expect_op(op, stash ? "OWNER" : "DATA_E", stash ? CS_S : CS_E, {what, ", then a GETS"});
    end
    check_stash_counts(exp_kept, exp_dropped, "stashing writes after recovery");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Reset in mid-stash
  // ---------------------------------------------------------------------
  task test_stash_reset_mid();
    line_data_t mem_lines[lidx_t];
    hn_io_op held;
    hn_io_op reading;
    longint t0;
    int target;
    bring_up();
    stash_regs(1, '1);
    clear_stash_counts();
    target = ag(1);

    // one stash sent with its answer held, one write waiting for its copy
    env.ag[target].stash_force = 1;
    env.ag[target].stash_reply_delay = REPLY_HOLD_LONG;
    t0 = env.now;
    held = stash_write(ln(4900), target, 1, 64'h4900);
    io_do(held, "stash whose answer is held over the reset");
    while (env.last_stash(ln(4900)) == null && env.now - t0 < STASH_WAIT) @(posedge vif.clk);
    expect_that(env.last_stash(ln(4900)) != null, "a DATA_STASH is out when the reset comes");
    env.mem.rd_lat_min = REPLY_HOLD_LONG;
    env.mem.rd_lat_max = REPLY_HOLD_LONG;
    reading = stash_write(ln(4901), ag(2), 0, 64'h4901);
    env.io.push(reading);
    wait_cycles(100);

    // reset; the agents and the memory model go with the home
    @(negedge vif.clk);
    env.rst_hold = 8;
    wait_cycles(2);
    env.mem.lines(mem_lines);
    env.chk.resync(mem_lines);
    repeat (6) @(negedge vif.clk);
    env.mem.rd_lat_min = NORMAL_LATENCY;
    env.mem.rd_lat_max = NORMAL_LATENCY;

    // the registers in the first cycle after reset
    expect_reg(REG_STASH_CTRL, 32'h0, "STASH_CTRL after a reset in mid-stash");
    expect_reg(REG_STASH_MASK, stash_mask_bits() & 32'hFFFF_FFFF,
               "STASH_MASK after a reset in mid-stash");
    expect_reg(REG_STASH_MASK_HI, stash_mask_bits() >> 32,
               "STASH_MASK_HI after a reset in mid-stash");
    expect_reg(REG_STASH_KEPT, 32'h0, "STASH_KEPT after a reset in mid-stash");
    expect_reg(REG_STASH_DROPPED, 32'h0, "STASH_DROPPED after a reset in mid-stash");
    stash_mask_now = '1;
    program_home();
    sweep_and_enable();
    exp_kept = 0;
    exp_dropped = 0;

    // stashing is off until software enables it again
    refused_write(ln(4902), target, 1, "stashing write after the reset");
    stash_regs(1, '1);
    env.ag[target].stash_force = 1;
    t0 = env.now;
    io_do(stash_write(ln(4900), target, 1, 64'h4910), "stash after the reset");
    expect_stash(ln(4900), target, t0, 1, "stash after the reset");
    exp_kept++;
    env.ag[target].stash_force = -1;
    check_stash_counts(exp_kept, exp_dropped, "after a reset in mid-stash");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Random traffic with stashing writes
  // ---------------------------------------------------------------------
  task test_random_stash();
    hn_op ops[$];
    hn_rng r;
    logic [AGENTS_MAX-1:0] mask;
    longint t0;
    r = new(seed * 67 + 47);
    bring_up();
    stress_settings(r);
    mask = '1;
    mask[r.below(cfg.agents)] = 1'b0;
    stash_regs(1, mask);
    clear_stash_counts();
    foreach (env.ag[a]) begin
      env.ag[a].stash_reply_delay = r.range(0, 40);
      env.ag[a].stash_evict_kept = r.pct(25);
    end
    gen_ops(r, RANDOM_OPS, 2000, 24, 3000, 40, 50, MIX_AMO, ops);
    stash_traffic(r, RANDOM_IO, 2000, 24, 20, 70);

    // the registers change while the I/O port is quiet
    t0 = env.now;
    while (env.io.n_open > 0 && env.now - t0 < 200000) @(posedge vif.clk);
    mask = '1;
    mask[r.below(cfg.agents)] = 1'b0;
    mask[r.below(cfg.agents)] = 1'b0;
    stash_regs(r.pct(80), mask);
    stash_traffic(r, RANDOM_IO, 2000, 24, 20, 70);
    wait_all(ops, 3_000_000);
    check_stash_counts(-1, -1, "random traffic");
    $display("METRIC random_stash_sent=%0d", hn_model_stash_sent());
    $display("METRIC random_stash_kept=%0d", hn_model_stash_kept());
    $display("METRIC random_stash_dropped=%0d", hn_model_stash_dropped());
    report_agent_stashes("random_stash");
    expect_that(hn_model_stash_sent() > 0 && hn_model_stash_kept() > 0, $sformatf(
                "random traffic: %0d stashes sent, %0d kept, want some of each",
                hn_model_stash_sent(),
                hn_model_stash_kept()
                ));
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // The testbench's own handling of DATA_STASH, without the home
  // ---------------------------------------------------------------------
  // Beats are handed to the fabric as if the home had sent them, for
  // stashing writes that the I/O master never issued, and the answers are
  // kept from the home. The home is told nothing, so the agent's credit
  // bookkeeping is put back around each beat.
  function void fake_write(line_addr_t line, int target);
    hn_io_op w;
    w = new();
    w.write = 1;
    w.addr = {line, 6'd0};
    w.beats = 2;
    w.wstrb = '1;
    w.hint.stash = 1;
    w.hint.target = STASH_TGT_W'(target);
    env.io.stash_wr.push_back(w);
  endfunction

  task fake_beat(line_addr_t line, int target, int trk, int beat, bit good = 1);
    dat_msg_t   m;
    line_data_t d;
    d = env.chk.get(line_index(line));
    if (!good) d = ~d;
    m = '0;
    m.op = DAT_DATA_STASH;
    m.dst = agent_t'(target);
    m.trk = trk_t'(trk);
    m.addr = line;
    m.beat = beat[0];
    m.data = d[beat*BEAT_W+:BEAT_W];
    @(negedge vif.clk);
    env.ag[target].room_dat++;
    env.ag[target].give_dat--;
    env.stash_beat(m, env.now);
  endtask

  // The answer the agent would send, taken back before it leaves
  task take_answer(int target, int trk, rsp_op_e op, string what);
    longint t0;
    t0 = env.now;
    while (env.ag[target].stash_rsp.size() == 0 && env.now - t0 < 100) @(negedge vif.clk);
    expect_that(env.ag[target].stash_rsp.size() == 1, $sformatf(
                "%s: %0d answers held, want 1", what, env.ag[target].stash_rsp.size()));
    if (env.ag[target].stash_rsp.size() == 0) return;
    expect_that(
        env.ag[target].stash_rsp[0].op == op && int'(env.ag[target].stash_rsp[0].trk) == trk &&
                    int'(env.ag[target].stash_rsp[0].src) == target &&
                    env.ag[target].stash_rsp[0].dst == '0 && env.ag[target].stash_rsp[0].txn == '0,
        $sformatf(
        "%s: answer %s from %0d on tracker %0d, want %s on tracker %0d",
        what,
        env.ag[target].stash_rsp[0].op.name(),
        env.ag[target].stash_rsp[0].src,
        env.ag[target].stash_rsp[0].trk,
        op.name(),
        trk
        ));
    env.ag[target].stash_rsp.delete();
    env.ag[target].stash_rsp_t.delete();
  endtask

  task test_stash_bench();
    line_addr_t x;
    line_addr_t y;
    hn_op op;
    hn_stash_in got;
    int t;
    bring_up();
    foreach (env.ag[a]) env.ag[a].stash_reply_delay = 1_000_000;

    // one line kept: the agent holds the beats' data in E
    t = ag(1);
    x = ln(5100);
    env.ag[t].stash_force = 1;
    fake_write(x, t);
    fake_beat(x, t, 5, 0);
    fake_beat(x, t, 5, 1);
    take_answer(t, 5, RSP_STASH_KEPT, "kept stash");
    expect_state(t, x, CS_E, "kept stash");
    expect_that(env.ag[t].dat[x] == env.chk.get(line_index(x)),
                "kept stash: the agent holds the data");
    expect_that(env.last_stash(x) != null && env.last_stash(x).known && env.last_stash(x).trk == 5,
                "kept stash: the fabric matched the beats to the line");
    env.ag[t].set_st(x, CS_I);

    // two lines for one target, beats of both interleaved and the later
    // write's first: each is matched by its line
    t = ag(2);
    x = ln(5101);
    y = ln(5102);
    env.ag[t].stash_force = 0;
    fake_write(x, t);
    fake_write(y, t);
    fake_beat(y, t, 7, 1);
    fake_beat(x, t, 8, 0);
    fake_beat(y, t, 7, 0);
    fake_beat(x, t, 8, 1);
    wait_cycles(4);
    got = env.ag[t].stash_of(y);
    expect_that(got != null && got.trk == 7 && !got.kept && got.why == "told to drop",
                "interleaved stashes: the later write's line on its tracker, dropped");
    got = env.ag[t].stash_of(x);
    expect_that(got != null && got.trk == 8 && !got.kept,
                "interleaved stashes: the earlier write's line");
    expect_that(env.ag[t].stash_rsp.size() == 2, $sformatf(
                "interleaved stashes: %0d answers, want 2", env.ag[t].stash_rsp.size()));
    env.ag[t].stash_rsp.delete();
    env.ag[t].stash_rsp_t.delete();
    expect_state(t, x, CS_I, "dropped stash");

    // a request of the target's own for the line is outstanding: dropped
    // although the agent is told to keep
    t = ag(3);
    x = ln(5103);
    env.ag[t].stash_force = 1;
    env.ag[t].hold_req = 1;
    op = start(AOP_LOAD, t, x);
    wait_cycles(2);
    fake_write(x, t);
    fake_beat(x, t, 9, 0);
    fake_beat(x, t, 9, 1);
    take_answer(t, 9, RSP_STASH_DROPPED, "stash with a request outstanding");
    got = env.ag[t].stash_of(x);
    expect_that(got != null && got.why == "request outstanding",
                "stash with a request outstanding: dropped for rule 8");
    env.ag[t].hold_req = 0;
    wait_op(op);
    expect_op(op, "DATA_E", CS_E, "the held GETS after the stash");

    // the answer is held for the set cycles, then queued for the home
    t = ag(0);
    x = ln(5104);
    env.ag[t].stash_force = 1;
    env.ag[t].stash_reply_delay = 50;
    fake_write(x, t);
    fake_beat(x, t, 11, 0);
    fake_beat(x, t, 11, 1);
    wait_cycles(20);
    expect_that(env.ag[t].stash_rsp.size() == 1 && env.ag[t].rsp_q.size() == 0,
                "the answer is still held");
    env.ag[t].stash_rsp_t[0] = env.now + 1_000_000;
    take_answer(t, 11, RSP_STASH_KEPT, "held answer");
    env.ag[t].set_st(x, CS_I);
    foreach (env.ag[a]) begin
      env.ag[a].stash_reply_delay = 0;
      env.ag[a].stash_force = -1;
    end
    report_agent_stashes("stash_bench");
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "stash": test_stash();
      "stash_target_pending": test_stash_target_pending();
      "stash_sharer_target": test_stash_sharer_target();
      "stash_chained_request": test_stash_chained_request();
      "stash_dropped_then_read": test_stash_dropped_then_read();
      "stash_wstall": test_stash_wstall();
      "stash_partial_bad_read": test_stash_partial_bad_read();
      "stash_recovery": test_stash_recovery();
      "stash_reset_mid": test_stash_reset_mid();
      "random_stash": test_random_stash();
      "stash_bench": test_stash_bench();
      default: ;
    endcase
  endtask
endclass
