// Requests for one bad line that meet in the intake
class hn_test_bad_addr extends hn_test_errors;

  // Carve-out of 4,096 blocks, so a stride of blocks through one set stays
  // below it
  localparam int BAD_BLOCKS = 4096;

  // Directory block whose entries the carve-out line's data overlays, and
  // the lines of that block held by agents across the rounds
  localparam int NEIGHBOUR_BLOCK = 37;
  localparam int NEIGHBOUR_E = 1;
  localparam int NEIGHBOUR_M = 2;
  localparam int NEIGHBOUR_S = 3;
  localparam int NEIGHBOUR_ALIAS = 8;
  localparam int EVICT_STRIDE = 10;

  // Idle cycles between two REQ handshakes, and I/O pushes against the
  // first agent's release
  localparam int SPACING_MAX = 2;
  localparam int IO_OFFSET_FIRST = -4;
  localparam int IO_OFFSET_LAST = 4;

  localparam int QUEUE_BOUND = 200;
  localparam int ERR_SETTLE = 16;
  localparam int RANDOM_OPS_PER_AGENT = 24;

  // Request pairs, first and second at the intake
  req_op_e first_ops[9] = '{
      REQ_GETS,
      REQ_GETS,
      REQ_GETX,
      REQ_GETX,
      REQ_GET_INSTR,
      REQ_PUTX,
      REQ_GETX,
      REQ_EJECT,
      REQ_ATOMIC
  };
  req_op_e second_ops[9] = '{
      REQ_GETS,
      REQ_GETX,
      REQ_GETS,
      REQ_GETX,
      REQ_UPGRADE,
      REQ_GETS,
      REQ_EJECT,
      REQ_PUTX,
      REQ_GETS
  };

  int round_count;
  axi_addr_t watched[$];
  bit watched_had[axi_addr_t];
  beat_t watched_beat[axi_addr_t];
  int watched_writes[axi_addr_t];

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name == "bad_addr_chain";
  endfunction

  function line_addr_t neighbour(int entry);
    return ln(longint'(NEIGHBOUR_BLOCK) * 16 + longint'(entry));
  endfunction

  function axi_addr_t byte_of(longint idx);
    return axi_addr_t'(idx) << 6;
  endfunction

  // ---------------------------------------------------------------------
  // Memory that a bad line could reach
  // ---------------------------------------------------------------------

  // Both beats of the line's data and of the block its entry would sit in
  function void watch_line(line_addr_t x);
    axi_addr_t data;
    axi_addr_t entry;
    data = byte_of(longint'(line_index(x)));
    entry = cfg.dir_base + (axi_addr_t'(line_index(x)) << 2);
    entry[5:0] = '0;
    watched.delete();
    watched.push_back(data);
    watched.push_back(data + 32);
    watched.push_back(entry);
    watched.push_back(entry + 32);
  endfunction

  function void snap_memory();
    watched_had.delete();
    watched_beat.delete();
    watched_writes.delete();
    foreach (watched[i]) begin
      axi_addr_t a;
      a = watched[i];
      watched_had[a] = env.mem.mem.exists(a);
      watched_beat[a] = watched_had[a] ? env.mem.mem[a] : '0;
      watched_writes[a] = env.mem.n_aw_to.exists(a) ? env.mem.n_aw_to[a] : 0;
    end
  endfunction

  function void expect_memory(string what);
    foreach (watched[i]) begin
      axi_addr_t a;
      bit had;
      int writes;
      a = watched[i];
      had = env.mem.mem.exists(a);
      writes = env.mem.n_aw_to.exists(a) ? env.mem.n_aw_to[a] : 0;
      expect_that(had == watched_had[a] && (!had || env.mem.mem[a] == watched_beat[a]), $sformatf(
                  "%s: memory beat %h changed", what, a));
      expect_that(writes == watched_writes[a], $sformatf(
                  "%s: %0d writes to %h", what, writes - watched_writes[a], a));
    end
  endfunction

  // ---------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------
  task zero_log();
    clear_log();
    apb_write(REG_ERR_LOST, 0);
    for (int t = 0; t < ERR_TYPES; t++) apb_write(count_reg(t), 0);
  endtask

  // n bad requests since zero_log: n PROTOCOL events, the first recorded
  // with the line, the others lost
  task expect_protocol(int n, line_addr_t x, string what);
    logic [31:0] v;
    wait_cycles(ERR_SETTLE);
    for (int t = 0; t < ERR_TYPES; t++) begin
      apb_read(count_reg(t), v);
      if (t == int'(ERR_PROTOCOL))
        expect_that(v == 32'(n), $sformatf("%s: PROTOCOL count %0d, want %0d", what, v, n));
      else expect_that(v == 0, $sformatf("%s: %s count %0d, want 0", what, err_name(t), v));
    end
    apb_read(REG_ERR_STATUS, v);
    expect_that(v == bit_of(ERR_PROTOCOL), $sformatf("%s: ERR_STATUS %h", what, v));
    apb_read(REG_ERR_LOST, v);
    expect_that(v == 32'(n - 1), $sformatf("%s: ERR_LOST %0d, want %0d", what, v, n - 1));
    expect_first(ERR_PROTOCOL, x, 1, what);
  endtask

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------
  function hn_op raw(int agent, req_op_e rop, line_addr_t x);
    hn_op op;
    op = mk(AOP_RAW, agent, x);
    op.raw_op = rop;
    op.dword = dword_idx_t'(op.id % 8);
    op.value = 64'(op.id);
    return op;
  endfunction

  // Each agent's request waits in its own queue until released; start_at[i]
  // is the cycle of op i's release counted from the first. The REQ
  // handshakes of the ops must then follow each other as released, one
  // cycle at the least. The I/O transfer, if any, is pushed io_at cycles
  // from the first release.
  task send_spaced(hn_op ops[$], int start_at[$], hn_io_op io, int io_at, string what);
    longint hs[$];
    longint t0;
    int pending;
    int step;
    foreach (ops[i]) begin
      env.ag[ops[i].agent].hold_req = 1;
      env.push(ops[i]);
      hs.push_back(-1);
    end
    t0 = env.now;
    @(negedge vif.clk);
    foreach (ops[i]) begin
      while ((env.ag[ops[i].agent].req_q.size() != 1 || env.ag[ops[i].agent].crd_req == 0) &&
             env.now - t0 < QUEUE_BOUND)
      @(negedge vif.clk);
      expect_that(env.ag[ops[i].agent].req_q.size() == 1, $sformatf(
                  "%s: agent %0d's request is queued", what, ops[i].agent));
    end

    pending = ops.size();
    step = (io != null && io_at < 0) ? io_at : 0;
    t0 = env.now;
    while ((pending > 0 || step <= io_at) && env.now - t0 < QUEUE_BOUND) begin
      if (io != null && step == io_at) env.io.push(io);
      foreach (ops[i]) if (step == start_at[i]) env.ag[ops[i].agent].hold_req = 0;
      @(negedge vif.clk);
      step++;
      foreach (ops[i]) begin
        if (hs[i] < 0 && env.ag[ops[i].agent].req_q.size() == 0) begin
          hs[i] = env.now;
          pending--;
        end
      end
    end
    foreach (ops[i]) env.ag[ops[i].agent].hold_req = 0;
    expect_that(pending == 0, $sformatf("%s: every request handed to the home", what));
    for (int i = 1; i < ops.size(); i++) begin
      longint want;
      want = longint'(start_at[i] - start_at[i-1]);
      if (want < 1) want = 1;
      expect_that(hs[i] - hs[i-1] == want, $sformatf(
                  "%s: REQ handshakes %0d cycles apart, want %0d", what, hs[i] - hs[i-1], want));
    end
  endtask

  // One round: the requests and the I/O transfer on x, then every check
  task bad_round(line_addr_t x, hn_op ops[$], int start_at[$], hn_io_op io, int io_at, string what);
    longint n_aw0;
    longint n_dat0;
    longint n_fwd0;
    longint n_rsp0;
    longint t0;
    int n;
    round_count++;
    zero_log();
    snap_memory();
    n_aw0  = env.mem.n_aw;
    n_dat0 = env.n_dat_out;
    n_fwd0 = env.n_fwd;
    n_rsp0 = env.n_rsp_out;

    send_spaced(ops, start_at, io, io_at, what);
    foreach (ops[i]) wait_op(ops[i]);
    if (io != null) begin
      t0 = env.now;
      while (!io.done && env.now - t0 < longint'(cfg.watchdog)) @(posedge vif.clk);
      expect_that(io.done && io.resp == AXI_RESP_SLVERR, $sformatf(
                  "%s: I/O %s answered with SLVERR", what, io.write ? "write" : "read"));
    end
    wait_idle();

    foreach (ops[i]) begin
      expect_that(ops[i].done && ops[i].error && ops[i].how == "ERROR", $sformatf(
                  "%s: %s from agent %0d answered with ERROR (got %s)",
                  what,
                  ops[i].raw_op.name(),
                  ops[i].agent,
                  ops[i].how
                  ));
      expect_state(ops[i].agent, x, CS_I, what);
    end
    expect_that(env.n_dat_out == n_dat0, $sformatf(
                "%s: %0d data beats went out", what, env.n_dat_out - n_dat0));
    expect_that(env.n_fwd == n_fwd0, $sformatf("%s: %0d forwards went out", what, env.n_fwd - n_fwd0
                ));
    expect_that(env.n_rsp_out - n_rsp0 == longint'(ops.size()), $sformatf(
                "%s: %0d responses for %0d requests", what, env.n_rsp_out - n_rsp0, ops.size()));
    expect_that(env.mem.n_aw == n_aw0, $sformatf("%s: %0d memory writes", what, env.mem.n_aw - n_aw0
                ));
    expect_memory(what);
    n = ops.size() + (io != null ? 1 : 0);
    expect_protocol(n, x, what);
  endtask

  function int other_agent(int a, int k);
    return (a + 1 + k % (cfg.agents - 1)) % cfg.agents;
  endfunction

  // Every pair at every spacing, three agents at once, and two agents with
  // an I/O transfer pushed at a sweep of offsets
  task bad_line_rounds(line_addr_t x, string where);
    watch_line(x);
    foreach (first_ops[p]) begin
      for (int spacing = 0; spacing <= SPACING_MAX; spacing++) begin
        hn_op ops[$];
        int start_at[$];
        int a;
        int b;
        a = round_count % cfg.agents;
        b = other_agent(a, round_count / cfg.agents);
        ops.push_back(raw(a, first_ops[p], x));
        ops.push_back(raw(b, second_ops[p], x));
        start_at.push_back(0);
        start_at.push_back(spacing + 1);
        bad_round(x, ops, start_at, null, 0, $sformatf(
                  "%s, %s then %s, %0d idle cycles",
                  where,
                  first_ops[p].name(),
                  second_ops[p].name(),
                  spacing
                  ));
      end
    end

    for (int spacing = 0; spacing <= SPACING_MAX; spacing++) begin
      hn_op ops[$];
      int start_at[$];
      int a;
      a = round_count % cfg.agents;
      ops.push_back(raw(a, REQ_GETX, x));
      ops.push_back(raw(other_agent(a, 0), REQ_GETS, x));
      ops.push_back(raw(other_agent(a, 1), REQ_GETX, x));
      start_at.push_back(0);
      start_at.push_back(spacing + 1);
      start_at.push_back(2 * spacing + 2);
      bad_round(x, ops, start_at, null, 0, $sformatf(
                "%s, three agents, %0d idle cycles", where, spacing));
    end

    for (int at = IO_OFFSET_FIRST; at <= IO_OFFSET_LAST; at++) begin
      hn_op ops[$];
      int start_at[$];
      hn_io_op io;
      int a;
      a  = round_count % cfg.agents;
      io = io_read(x, round_count % (1 << IO_ID_W), 2);
      if (at % 2 != 0) begin
        io.write = 1;
        io.wdata = {8{64'(round_count)}};
        io.wstrb = '1;
      end
      io.expect_err = 1;
      ops.push_back(raw(a, REQ_GETS, x));
      ops.push_back(raw(other_agent(a, 0), REQ_GETX, x));
      start_at.push_back(0);
      start_at.push_back(1);
      bad_round(x, ops, start_at, io, at, $sformatf(
                "%s, I/O %s pushed at %0d", where, io.write ? "write" : "read", at));
    end
  endtask

  // ---------------------------------------------------------------------
  // The test
  // ---------------------------------------------------------------------
  task test_bad_addr_chain();
    hn_op op;
    hn_op ops[$];
    hn_rng r;
    line_addr_t carve;
    line_addr_t beyond;
    int state0[4];
    line_addr_t nb[4];
    hn_op stride[$];
    r = new(seed * 41 + 3);
    cfg.place_carveout(BAD_BLOCKS);
    bring_up();

    // The carve-out line's data is the neighbours' directory block, and
    // the line past the directory would meet the alias neighbour if its
    // index wrapped
    carve = cfg.line_of(lidx_t'(cfg.dir_base >> 6) + lidx_t'(NEIGHBOUR_BLOCK));
    beyond = cfg.line_of(
        lidx_t'(cfg.dir_blocks) * 16 + lidx_t'(NEIGHBOUR_BLOCK) * 16 + lidx_t'(NEIGHBOUR_ALIAS));
    nb[0] = neighbour(NEIGHBOUR_E);
    nb[1] = neighbour(NEIGHBOUR_M);
    nb[2] = neighbour(NEIGHBOUR_S);
    nb[3] = neighbour(NEIGHBOUR_ALIAS);

    load(0, nb[0], op);
    expect_op(op, "DATA_E", CS_E, "neighbour in E");
    store(1, nb[1], op);
    expect_op(op, "DATA_E", CS_M, "neighbour in M");
    ifetch(2, nb[2], op);
    ifetch(3, nb[2], op);
    expect_op(op, "DATA_S", CS_S, "neighbour in S");
    load(0, nb[3], op);
    expect_op(op, "DATA_E", CS_E, "alias neighbour in E");

    // Evict the neighbours' block, so their next look-up reads it from memory
    for (int k = 1; k <= EVICT_STRIDE; k++) begin
      op = mk(
          AOP_LOAD,
          cfg.agents - 1,
          ln(
              (longint'(NEIGHBOUR_BLOCK) + longint'(k) * cfg.sets) * 16 + 1)
      );
      env.push(op);
      stride.push_back(op);
    end
    wait_all(stride, 100000);
    wait_idle();
    $display("neighbours' directory block written back %0d times", env.mem.n_aw_to.exists(
             cfg.dir_base + byte_of(NEIGHBOUR_BLOCK)) ? env.mem.n_aw_to[cfg.dir_base+byte_of(
             NEIGHBOUR_BLOCK)] : 0);
    foreach (nb[i]) state0[i] = hn_model_dir_state(longint'(nb[i]));

    bad_line_rounds(carve, "carve-out line");
    bad_line_rounds(beyond, "line past DIR_BLOCKS");
    $display("%0d rounds of bad requests", round_count);

    foreach (nb[i]) begin
      expect_that(hn_model_dir_state(longint'(nb[i])) == state0[i], $sformatf(
                  "neighbour %h: model entry unchanged", nb[i]));
    end
    expect_state(0, nb[0], CS_E, "neighbour kept in E");
    expect_state(1, nb[1], CS_M, "neighbour kept in M");
    expect_state(2, nb[2], CS_S, "neighbour kept in S");
    expect_state(3, nb[2], CS_S, "neighbour kept in S");
    expect_state(0, nb[3], CS_E, "alias neighbour kept in E");

    // The neighbours' entries come back from memory as they were left
    load(1, nb[0], op);
    expect_op(op, "OWNER", CS_S, "GETS of the neighbour in E");
    store(2, nb[1], op);
    expect_op(op, "OWNER_DIRTY", CS_M, "GETX of the neighbour in M");
    store(0, nb[2], op);
    expect_op(op, "DATA_E", CS_M, "GETX of the neighbour in S");
    expect_that(op.acks == 2, $sformatf("GETX of the neighbour in S: %0d acks, want 2", op.acks));
    store(3, nb[3], op);
    expect_op(op, "OWNER", CS_M, "GETX of the alias neighbour");

    // Ordinary traffic on and around the neighbours' block
    zero_log();
    gen_ops(r, RANDOM_OPS_PER_AGENT, longint'(NEIGHBOUR_BLOCK) * 16, 16, 3000, 16, 40, MIX_DEFAULT,
            ops);
    wait_all(ops, 200000);
    foreach (ops[i]) begin
      expect_that(ops[i].done && !ops[i].error, $sformatf(
                  "agent %0d %s line %h after the bad rounds completed without error",
                  ops[i].agent,
                  ops[i].kind.name(),
                  ops[i].line
                  ));
    end
    wait_idle();
    check_no_error_logged("traffic after the bad rounds");
    finish_test();
  endtask

  task run_named(string name);
    if (name == "bad_addr_chain") test_bad_addr_chain();
  endtask
endclass
