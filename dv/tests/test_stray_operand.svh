// OPERAND beats that name a tracker which does not wait for them
class hn_test_stray_operand extends hn_test_errors;

  // An atomic that waits longer than this for its result is taken as hung
  localparam int HANG_BOUND = 5000;
  localparam int OPERAND_HOLD = 300;
  localparam logic [63:0] STRAY_VALUE = 64'hBAD0_0000_0000_0BAD;

  int bad_base;
  bit hung;  // an atomic never got its result, so its line stays blocked

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"stray_operand"};
  endfunction

  // A DATA in beat from agent a naming tracker trk, with no request of a's
  // behind it
  function void send_stray(int a, dat_op_e op, int trk, bit beat, beat_t data);
    dat_msg_t m;
    m = '0;
    m.op = op;
    m.src = agent_t'(a);
    m.trk = trk_t'(trk);
    m.beat = beat;
    m.data = data;
    env.ag[a].dat_q.push_back(m);
    env.ag[a].dat_q_t.push_back(env.now);
  endfunction

  function void send_operand(int a, int trk, logic [63:0] value);
    beat_t b;
    b = '0;
    b[63:0] = value;
    send_stray(a, DAT_OPERAND, trk, 1'b0, b);
  endfunction

  task wait_sent(int a, string what);
    longint t0;
    t0 = env.now;
    while (env.ag[a].dat_q.size() > 0 && env.now - t0 < 1000) @(posedge vif.clk);
    expect_that(env.ag[a].dat_q.size() == 0, $sformatf("%s: the home took the beat", what));
    // the log sees an event two cycles after its unit
    wait_cycles(16);
  endtask

  task mark();
    clear_log();
    mark_counts();
    bad_base = hn_model_bad_inputs();
  endtask

  // One PROTOCOL error for each stray beat, naming the agent the model
  // found breaking the rules, and nothing else logged
  task expect_stray_logged(int sender, string what, int beats = 1);
    logic [31:0] info;
    int model_src;
    expect_that(hn_model_bad_inputs() - bad_base == beats, $sformatf(
                "%s: the model saw %0d rule breaks, want %0d", what,
                hn_model_bad_inputs() - bad_base, beats));
    model_src = hn_model_bad_input_src();
    expect_that(model_src == sender, $sformatf(
                "%s: the model names agent %0d, the beat came from %0d", what, model_src, sender));
    expect_count(ERR_PROTOCOL, beats, beats, what);
    for (int t = 0; t < ERR_TYPES; t++) begin
      if (t != int'(ERR_PROTOCOL)) expect_count(t, 0, 0, what);
    end
    expect_first(ERR_PROTOCOL, '0, 0, what);
    apb_read(REG_ERR_INFO, info);
    expect_that(int'(info[11:6]) == model_src, $sformatf(
                "%s: ERR_INFO %h names agent %0d, want %0d", what, info, info[11:6], model_src));
  endtask

  // The agent's check of the old value and a later load by another agent
  // show whose operand the atomic used
  task expect_served(hn_op am, int reader, string what);
    hn_op rd;
    expect_op(am, "ATOMIC_RESULT", CS_I, what);
    expect_that(am.dbids == 1 && am.operands == 1, $sformatf(
                "%s: %0d DBID and %0d OPERAND, want one each", what, am.dbids, am.operands));
    load(reader, am.line, rd);
    expect_op(rd, "DATA_E", CS_E, $sformatf("%s: load after the atomic", what));
  endtask

  task wait_result(hn_op am, string what);
    longint t0;
    t0 = env.now;
    while (!am.done && env.now - t0 < HANG_BOUND) @(posedge vif.clk);
    if (!am.done) begin
      env.chk.error($sformatf(
                    "%s: agent %0d's atomic on tracker %0d got no ATOMIC_RESULT in %0d cycles",
                    what, am.agent, am.trk, HANG_BOUND));
      dump_open();
      hung = 1;
    end
  endtask

  // Right after bring-up, a beat for an idle tracker. The agent's atomics
  // then run one at a time until one is given that tracker.
  task idle_tracker(int sender, int requester, int trk, string what);
    hn_op am;
    bit hit;
    string label;
    mark();
    send_operand(sender, trk, STRAY_VALUE);
    wait_sent(sender, what);
    expect_stray_logged(sender, what);

    hit = 0;
    for (int k = 0; k < 2 * cfg.trackers && !hit; k++) begin
      longint t0;
      am = mk(AOP_ATOMIC, requester, ln(2600 + longint'(k)));
      am.amo = AMO_ADD;
      am.dword = dword_idx_t'(k % 8);
      am.value = 64'(k + 1);
      env.push(am);
      t0 = env.now;
      while (am.trk < 0 && !am.done && env.now - t0 < HANG_BOUND) @(posedge vif.clk);
      hit = (am.trk == trk);
      if (hit) label = what;
      else label = $sformatf("%s: atomic %0d ahead of the tracker", what, k);
      wait_result(am, label);
    end
    expect_that(hit, $sformatf("%s: none of %0d atomics was given tracker %0d", what,
                               2 * cfg.trackers, trk));
    if (!hit || !am.done) return;
    expect_served(am, ag(7), $sformatf("%s: atomic on tracker %0d", what, trk));
    expect_count(ERR_PROTOCOL, 1, 1, $sformatf("%s, after the atomic", what));
  endtask

  // A beat from another agent for a tracker that waits for an atomic's
  // operand, ahead of the requester's own
  task wrong_source(int sender, int requester, string what);
    hn_op am;
    longint t0;
    mark();
    cfg.out_delay[requester] = OPERAND_HOLD;
    am = mk(AOP_ATOMIC, requester, ln(2800));
    am.amo = AMO_ADD;
    am.dword = dword_idx_t'(2);
    am.value = 64'd5;
    env.push(am);
    t0 = env.now;
    while (am.trk < 0 && !am.done && env.now - t0 < HANG_BOUND) @(posedge vif.clk);
    expect_that(am.trk >= 0, $sformatf("%s: the atomic got its DBID", what));
    if (am.trk < 0) return;
    send_operand(sender, am.trk, STRAY_VALUE);
    wait_sent(sender, what);
    expect_stray_logged(sender, what);
    wait_result(am, what);
    cfg.out_delay[requester] = 0;
    if (am.done) expect_served(am, ag(7), what);
  endtask

  task test_stray_operand();
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    idle_tracker(ag(15), ag(6), cfg.trackers - 6, "OPERAND for an idle tracker");
    wrong_source(ag(9), ag(4), "OPERAND from another agent");

    // A hung atomic would keep the final wait for an idle testbench going
    // to its bound, so the test ends here
    if (hung) begin
      $display("testbench errors %0d, model errors %0d", env.chk.errors, hn_model_errors());
      end_test(0);
    end
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "stray_operand": test_stray_operand();
      default: ;
    endcase
  endtask
endclass
