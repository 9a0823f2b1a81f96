// WB_DATA beats that name a tracker which does not wait for them from
// their sender
class hn_test_wb_data_wrong_source extends hn_test_stray_operand;

  localparam int FWD_HOLD = 5000;
  localparam int FWD_BOUND = 2000;
  localparam int WB_HOLD = 300;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"wb_data_wrong_source"};
  endfunction

  // Agent number full, or fallback in a build with fewer agents
  function int pick(int full, int fallback);
    return full < cfg.agents ? full : fallback;
  endfunction

  function beat_t stray_beat();
    return {(BEAT_W / 64) {STRAY_VALUE}};
  endfunction

  function bit has_stray(line_data_t d);
    for (int w = 0; w < BEATS * BEAT_W / 64; w++) if (d[w*64+:64] == STRAY_VALUE) return 1;
    return 0;
  endfunction

  // Until the owner holds a forward of kind op for line x, whose tracker
  // is returned (-1 if it never came)
  task wait_held_fwd(int owner, fwd_op_e op, line_addr_t x, string what, output int trk);
    longint t0;
    trk = -1;
    t0 = env.now;
    while (trk < 0 && env.now - t0 < FWD_BOUND) begin
      @(posedge vif.clk);
      foreach (env.ag[owner].fwd_in[i]) begin
        if (env.ag[owner].fwd_in[i].op == op && env.ag[owner].fwd_in[i].addr == x)
          trk = int'(env.ag[owner].fwd_in[i].trk);
      end
    end
    expect_that(trk >= 0, $sformatf("%s: agent %0d got %s for line %h", what, owner, op.name(), x));
  endtask

  // No agent's copy and no line of memory holds the stray value
  function void expect_no_stray(string what);
    line_data_t mem_lines[lidx_t];
    env.mem.lines(mem_lines);
    foreach (mem_lines[l]) begin
      expect_that(!has_stray(mem_lines[l]), $sformatf(
                  "%s: memory line index %h holds the stray value", what, l));
    end
    foreach (env.ag[a]) begin
      foreach (env.ag[a].dat[x]) begin
        if (env.ag[a].state(x) != CS_I) begin
          expect_that(!has_stray(env.ag[a].dat[x]), $sformatf(
                      "%s: agent %0d holds the stray value in line %h", what, a, x));
        end
      end
    end
  endfunction

  // Owner in M, GETX from the requester, and both beats from the sender
  // while the owner still holds FWD_GETX. The tracker waits for COMP_ACK
  // alone, so neither beat is for it.
  task forwarded_getx(int owner, int requester, int sender, longint idx, string what);
    hn_op op;
    hn_op rd;
    line_addr_t x;
    line_data_t g;
    line_data_t kept;
    int trk;
    x = ln(idx);
    store(owner, x, op);
    expect_op(op, "DATA_E", CS_M, $sformatf("%s: store of agent %0d", what, owner));
    g = env.chk.get(line_index(x));
    kept = env.mem.read_line(line_byte_addr(x));

    mark();
    env.ag[owner].hold_fwd_op = FWD_GETX;
    env.ag[owner].hold_fwd_until = env.now + FWD_HOLD;
    rd = mk(AOP_RAW, requester, x);
    rd.raw_op = REQ_GETX;
    env.push(rd);
    wait_held_fwd(owner, FWD_GETX, x, what, trk);
    if (trk < 0) return;
    send_stray(sender, DAT_WB_DATA, trk, 1'b0, stray_beat());
    send_stray(sender, DAT_WB_DATA, trk, 1'b1, stray_beat());
    wait_sent(sender, what);
    expect_that(!rd.done, $sformatf("%s: the GETX waits for the owner", what));
    expect_stray_logged(sender, what, 2);

    env.ag[owner].release_fwd();
    wait_op(rd);
    expect_op(rd, "OWNER_DIRTY", CS_M, $sformatf("%s: GETX of agent %0d", what, requester));
    expect_that(rd.trk == trk, $sformatf("%s: OWNER_DATA names tracker %0d, want %0d", what,
                                         rd.trk, trk));
    expect_that(env.ag[requester].dat[x] == g, $sformatf(
                "%s: agent %0d has agent %0d's line", what, requester, owner));
    wait_idle();
    expect_that(env.mem.read_line(line_byte_addr(x)) == kept, $sformatf(
                "%s: memory of line %h unchanged by the GETX", what, x));
    expect_count(ERR_PROTOCOL, 2, 2, $sformatf("%s, after the GETX", what));
  endtask

  // PUTX of the owner in M with its beats held, and one beat of the
  // sender's ahead of them
  task putx_beat(int owner, int sender, longint idx, bit beat, string what);
    hn_op op;
    hn_op ev;
    line_addr_t x;
    line_data_t g;
    x = ln(idx);
    store(owner, x, op);
    expect_op(op, "DATA_E", CS_M, $sformatf("%s: store of agent %0d", what, owner));
    g = env.chk.get(line_index(x));

    mark();
    cfg.out_delay[owner] = WB_HOLD;
    ev = mk(AOP_EVICT, owner, x);
    env.push(ev);
    wait_op(ev);
    expect_that(ev.how == "DBID" && ev.trk >= 0, $sformatf("%s: PUTX answered with %s", what,
                                                           ev.how));
    if (ev.trk < 0) return;
    send_stray(sender, DAT_WB_DATA, ev.trk, beat, stray_beat());
    wait_sent(sender, what);
    expect_that(env.ag[owner].dat_q.size() == 2, $sformatf(
                "%s: agent %0d's beats are still held", what, owner));
    expect_stray_logged(sender, what);
    cfg.out_delay[owner] = 0;

    wait_idle();
    expect_in_memory(x, g, what);
    expect_count(ERR_PROTOCOL, 1, 1, $sformatf("%s, after the write-back", what));
    load(ag(6), x, op);
    expect_op(op, "DATA_E", CS_E, $sformatf("%s: load after the write-back", what));
  endtask

  // Flush of a line the owner holds in M, with one beat of the sender's
  // while the owner still holds the RECALL
  task flush_recall(int owner, int sender, longint idx, bit beat, string what);
    hn_op op;
    line_addr_t x;
    line_data_t g;
    int trk;
    bit flushed;
    x = ln(idx);
    store(owner, x, op);
    expect_op(op, "DATA_E", CS_M, $sformatf("%s: store of agent %0d", what, owner));
    g = env.chk.get(line_index(x));

    mark();
    env.ag[owner].hold_fwd_op = FWD_RECALL;
    env.ag[owner].hold_fwd_until = env.now + FWD_HOLD;
    flushed = 0;
    // The flush polls MAINT_CMD over APB, so the log is read only after it
    fork
      begin
        maint(0, x, x, 0, what);
        flushed = 1;
      end
    join_none
    wait_held_fwd(owner, FWD_RECALL, x, what, trk);
    if (trk >= 0) begin
      send_stray(sender, DAT_WB_DATA, trk, beat, stray_beat());
      wait_sent(sender, what);
      expect_that(env.ag[owner].state(x) == CS_M, $sformatf(
                  "%s: agent %0d still holds the line in M", what, owner));
    end
    env.ag[owner].release_fwd();
    while (!flushed) @(posedge vif.clk);
    if (trk < 0) return;
    expect_stray_logged(sender, what);
    expect_uncached(x, what);
    expect_in_memory(x, g, what);
  endtask

  task test_wb_data_wrong_source();
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    forwarded_getx(ag(3), ag(5), pick(7, 2), 3000, "WB_DATA for a forwarded GETX");
    putx_beat(ag(3), ag(9), 3001, 1'b0, "WB_DATA from another agent for a PUTX");
    flush_recall(ag(3), cfg.agents > 16 ? 45 : pick(10, 1), 3002, 1'b1,
                 "WB_DATA from another agent for a flush's RECALL");
    expect_no_stray("after every case");
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "wb_data_wrong_source": test_wb_data_wrong_source();
      default: ;
    endcase
  endtask
endclass
