// Owner replies out of place in their write-back data
class hn_test_replies extends hn_test_errors;
  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"clean_between_beats", "recall_ack_after_data"};
  endfunction

  int bad_base;

  task mark_all();
    wait_idle();
    clear_log();
    mark_counts();
    bad_base = hn_model_bad_inputs();
  endtask

  // One PROTOCOL error with the line's address, nothing else logged, and
  // one rule break seen by the model
  task expect_one_protocol(line_addr_t x, string what);
    expect_count(ERR_PROTOCOL, 1, 1, what);
    for (int t = 0; t < ERR_TYPES; t++) begin
      if (t != int'(ERR_PROTOCOL)) expect_count(t, 0, 0, what);
    end
    expect_first(ERR_PROTOCOL, x, 1, what);
    expect_that(hn_model_bad_inputs() - bad_base == 1, $sformatf(
                "%s: the model saw %0d rule breaks, want 1", what, hn_model_bad_inputs() - bad_base
                ));
  endtask

  function void expect_model_entry(line_addr_t x, int state, agent_vec_t sharers, string what);
    int got_state;
    agent_vec_t got_sharers;
    got_state   = hn_model_dir_state(longint'(x));
    got_sharers = agent_vec_t'(hn_model_dir_sharers(longint'(x)));
    expect_that(got_state == state && (state != int'(DIR_S) || got_sharers == sharers), $sformatf(
                "%s: model entry of line %h is state %0d sharers %h, want state %0d sharers %h",
                what,
                x,
                got_state,
                got_sharers,
                state,
                sharers
                ));
  endfunction

  function agent_vec_t vec(int a);
    return agent_vec_t'(1) << a;
  endfunction

  // ---------------------------------------------------------------------
  // ACCEPTS or EJECT between the two WB_DATA beats of a FWD_GETS answer
  // ---------------------------------------------------------------------
  task clean_round(bit evicting, bit instr, line_addr_t x, string what);
    hn_op op;
    hn_op reader;
    hn_op ev;
    hn_agent own;
    line_data_t g;
    agent_vec_t want;
    own = env.ag[ag(0)];
    store(ag(0), x, op);
    g = env.chk.get(line_index(x));
    mark_all();

    own.clean_between_beats = 1;
    if (evicting) begin
      own.hold_req = 1;
      ev = start(AOP_EVICT, ag(0), x);
      wait_cycles(2);
    end
    reader = start(instr ? AOP_IFETCH : AOP_LOAD, ag(1), x);
    wait_op(reader);
    expect_op(reader, "OWNER", CS_S, $sformatf("%s: read served by the owner", what));
    own.hold_req = 0;
    if (evicting) begin
      wait_op(ev);
      expect_op(ev, "WB_ACK", CS_I, $sformatf("%s: the owner's PUTX after the forward", what));
    end
    wait_idle();
    expect_that(!own.clean_between_beats && own.ordered.size() == 0, $sformatf(
                "%s: the owner sent its reply between its beats", what));
    expect_one_protocol(x, what);
    expect_in_memory(x, g, what);
    want = evicting ? vec(ag(1)) : vec(ag(0)) | vec(ag(1));
    expect_model_entry(x, int'(DIR_S), want, what);

    // S{owner, reader} or S{reader}, seen by a GETX from a third agent
    store(ag(2), x, op);
    expect_op(op, "DATA_E", CS_M, $sformatf("%s: GETX after the reply", what));
    expect_state(ag(0), x, CS_I, $sformatf("%s: GETX after the reply", what));
    expect_state(ag(1), x, CS_I, $sformatf("%s: GETX after the reply", what));
    expect_that(op.acks == (evicting ? 1 : 2), $sformatf(
                "%s: GETX collected %0d acks, want %0d", what, op.acks, evicting ? 1 : 2));
  endtask

  task test_clean_between_beats();
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    for (int i = 0; i < 3; i++) begin
      clean_round(0, i == 2, ln(3200 + 2 * i), "ACCEPTS between the owner's beats");
      clean_round(1, i == 2, ln(3201 + 2 * i), "EJECT between the owner's beats");
    end
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // RECALL_ACK after one or both beats of the recalled owner's dirty data
  // ---------------------------------------------------------------------
  localparam line_strb_t PARTIAL_STRB = 64'h00F0_FF00_0000_0000;

  task recall_round(string kind, int ahead, line_addr_t x);
    hn_op op;
    hn_agent own;
    line_data_t g;
    line_data_t old;
    string what;
    what = $sformatf("%s, RECALL_ACK after %0d beats", kind, ahead);
    own  = env.ag[ag(0)];
    old  = env.chk.get(line_index(x));
    store(ag(0), x, op);
    g = env.chk.get(line_index(x));
    mark_all();
    own.recall_ack_after = ahead;

    case (kind)
      "flush": begin
        maint(0, x, x, 0, what);
        expect_in_memory(x, g, what);
      end
      "invalidate": begin
        maint(1, x, x, 0, what);
        expect_in_memory(x, old, what);
        env.chk.put(line_index(x), old);
      end
      "I/O partial write": begin
        hn_io_op io;
        longint  t0;
        io = new();
        io.write = 1;
        io.id = 3;
        io.beats = 1;
        io.addr = {x, 6'd0};
        io.addr[5] = 1'b1;
        for (int k = 0; k < 8; k++) io.wdata[k*64+:64] = mix64(64'(x) + 64'(k));
        io.wstrb = PARTIAL_STRB;
        env.io.push(io);
        t0 = env.now;
        while (!io.done && env.now - t0 < longint'(cfg.watchdog)) @(posedge vif.clk);
        expect_that(io.done && io.resp == AXI_RESP_OKAY, $sformatf("%s: write answered OKAY", what
                    ));
        wait_idle();
        expect_in_memory(x, env.chk.get(line_index(x)), what);
      end
      default: begin  // atomic, old value checked by the requester
        hn_op amo;
        amo = mk(AOP_ATOMIC, ag(1), x);
        amo.amo = AMO_ADD;
        amo.dword = dword_idx_t'(op.dword);
        amo.value = 64'h0000_0100_0000_0001;
        do_op(amo);
        expect_that(amo.done && !amo.error && !amo.poison, $sformatf("%s: completed", what));
        expect_that(
            amo.result == g[int'(op.dword)*64+:64], $sformatf(
            "%s: old value %h, want the owner's %h", what, amo.result, g[int'(op.dword)*64+:64]));
        wait_idle();
        expect_in_memory(x, env.chk.get(line_index(x)), what);
      end
    endcase
    expect_that(own.recall_ack_after < 0 && own.ordered.size() == 0, $sformatf(
                "%s: the owner sent RECALL_ACK after its beats", what));
    expect_uncached(x, what);
    expect_one_protocol(x, what);
    expect_model_entry(x, int'(DIR_I), '0, what);

    // the line is served from memory as I
    load(ag(2), x, op);
    expect_op(op, "DATA_E", CS_E, $sformatf("%s: GETS after it", what));
  endtask

  task test_recall_ack_after_data();
    bring_up();
    hn_model_set_option(HN_OPT_BAD_INPUT, 1);
    for (int ahead = 1; ahead <= BEATS; ahead++) begin
      recall_round("flush", ahead, ln(3300 + ahead));
      recall_round("I/O partial write", ahead, ln(3310 + ahead));
      recall_round("atomic", ahead, ln(3320 + ahead));
      recall_round("invalidate", ahead, ln(3330 + ahead));
    end
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "clean_between_beats": test_clean_between_beats();
      "recall_ack_after_data": test_recall_ack_after_data();
      default: ;
    endcase
  endtask
endclass
