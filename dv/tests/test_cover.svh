// Directed cases for the rarer rows, replies, stalls and resets
class hn_test_cover extends hn_test_errors;

  // Channels that a reset can find in flight
  localparam int CH_REQ = 0;
  localparam int CH_FWD = 1;
  localparam int CH_RSP_OUT = 2;
  localparam int CH_MEM_W = 3;
  localparam int CH_IO_W = 4;
  localparam int CH_IO_AR = 5;
  localparam int CH_IO_B = 6;
  localparam int CH_MEM_AW = 7;
  localparam int RESET_CHANNELS = 8;

  // DATA in has a round of its own after the others
  localparam int CH_DAT_IN = 8;
  localparam int DAT_IN_WRITE_BACKS = 8;
  localparam int RESET_ROUNDS = 4;

  // Cycles a reset round waits for every wanted channel at once
  localparam int RESET_WAIT = 3000;

  // Forwards an agent keeps its credits back for, before the split INV
  localparam int HELD_CREDITS = 4;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"cover_io", "cover_split", "cover_recovery", "cover_reset",
                        "cover_saturation"};
  endfunction

  // ---------------------------------------------------------------------
  // I/O transfers
  // ---------------------------------------------------------------------
  function hn_io_op io_write(line_addr_t line, int id, int beats, bit upper, line_strb_t strb,
                             logic [63:0] seed_value);
    hn_io_op op;
    op = io_read(line, id, beats);
    op.addr[5] = upper;
    op.write = 1;
    for (int k = 0; k < 8; k++) op.wdata[k*64+:64] = mix64(seed_value + 64'(k));
    op.wstrb = strb;
    return op;
  endfunction

  // Until a transfer already pushed to the I/O master completes
  task io_finish(hn_io_op op, string what);
    longint t0;
    t0 = env.now;
    while (!op.done && env.now - t0 < longint'(cfg.watchdog)) @(posedge vif.clk);
    expect_that(op.done, $sformatf("%s: I/O transfer %h completed", what, op.addr));
  endtask

  task io_wait_all(hn_io_op ops[$], string what);
    foreach (ops[i]) begin
      io_finish(ops[i], what);
      expect_that(ops[i].done && ops[i].resp == AXI_RESP_OKAY, $sformatf(
                  "%s: I/O %s %0d answered OKAY", what, ops[i].write ? "write" : "read", i));
    end
  endtask

  // Partial writes against S and a clean owner, owner evictions crossing
  // the forward of an I/O read, stalled R and B, and two writes and a read
  // of three IDs open on one line
  task test_cover_io();
    hn_op op;
    hn_op ev;
    hn_io_op io;
    hn_io_op open_ops[$];
    line_addr_t x;
    bring_up();

    // partial write to a line in S
    x = ln(1300);
    ifetch(ag(0), x, op);
    ifetch(ag(1), x, op);
    io = io_write(x, 1, 1, 1, {32'h00FF_0F00, 32'h0}, 64'h1300);
    io_wait(io);
    expect_that(io.resp == AXI_RESP_OKAY, "partial I/O write to S answered OKAY");
    expect_state(ag(0), x, CS_I, "partial I/O write invalidates the sharers");
    expect_state(ag(1), x, CS_I, "partial I/O write invalidates the sharers");
    load(ag(2), x, op);
    expect_op(op, "DATA_E", CS_E, "load after a partial I/O write to S");

    // partial write to a clean owner's line
    x = ln(1301);
    load(ag(0), x, op);
    expect_op(op, "DATA_E", CS_E, "clean owner before a partial I/O write");
    io = io_write(x, 2, 2, 0, {32'hF000_000F, 32'h0FF0_0000}, 64'h1301);
    io_wait(io);
    expect_that(io.resp == AXI_RESP_OKAY, "partial I/O write to a clean owner answered OKAY");
    expect_state(ag(0), x, CS_I, "partial I/O write recalls the clean owner");
    load(ag(2), x, op);
    expect_op(op, "DATA_E", CS_E, "load after a partial I/O write to a clean owner");

    // the owner's PUTX or EJECT is queued when the I/O read's FWD_GETS
    // reaches it, so it answers with its eviction and keeps nothing
    for (int i = 0; i < 4; i++) begin
      x = ln(1310 + i);
      if (i % 2 == 0) store(ag(0), x, op);
      else load(ag(0), x, op);
      cfg.out_delay[ag(0)] = (i < 2) ? 0 : 40;
      env.ag[ag(0)].hold_req = 1;
      ev = start(AOP_EVICT, ag(0), x);
      wait_cycles(2);
      io = io_read(x, 3 + i, 2);
      io_wait(io);
      expect_that(io.resp == AXI_RESP_OKAY, "I/O read crossing the owner's eviction answered OKAY");
      env.ag[ag(0)].hold_req = 0;
      wait_op(ev);
      expect_op(ev, "WB_ACK", CS_I, "eviction after the I/O read's FWD_GETS");
      load(ag(1), x, op);
      expect_op(op, "DATA_E", CS_E, "load after the owner answered with its eviction");
      wait_idle();
      cfg.out_delay[ag(0)] = 0;
    end

    // two writes and a read of three IDs on one line, with RREADY and
    // BREADY low so all three stay open
    x = ln(1320);
    store(ag(3), x, op);
    env.io.r_ready_pct = 0;
    env.io.b_ready_pct = 0;
    open_ops.push_back(io_write(x, 7, 2, 0, '1, 64'h1320));
    open_ops.push_back(io_write(x, 8, 1, 1, {32'h0000_FFFF, 32'h0}, 64'h1321));
    open_ops.push_back(io_read(x, 9, 2));
    foreach (open_ops[i]) env.io.push(open_ops[i]);
    wait_cycles(400);
    foreach (open_ops[i]) begin
      expect_that(!open_ops[i].done, $sformatf(
                  "I/O transfer %0d stays open while RREADY and BREADY are low", i));
    end
    env.io.r_ready_pct = 30;
    env.io.b_ready_pct = 30;
    io_wait_all(open_ops, "two writes and a read of three IDs");
    env.io.r_ready_pct = 100;
    env.io.b_ready_pct = 100;
    expect_state(ag(3), x, CS_I, "I/O writes recalled the owner");
    load(ag(1), x, op);
    expect_op(op, "DATA_E", CS_E, "load after the three I/O transfers");
    check_no_error_logged("I/O cases");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Multicast INV split for lack of FWD credits
  // ---------------------------------------------------------------------
  task test_cover_split();
    hn_op op;
    hn_op st;
    line_addr_t x;
    bring_up();

    // A negative count keeps the agent's next credits back from the home
    env.ag[ag(1)].give_fwd = -HELD_CREDITS;
    for (int i = 0; i <= HELD_CREDITS; i++) begin
      x = ln(1400 + i);
      for (int a = 1; a <= 3; a++) ifetch(ag(a), x, op);
      if (i < HELD_CREDITS) begin
        store(ag(0), x, op);
        expect_op(op, "DATA_E", CS_M, "GETX to S while credits are still held by the home");
        expect_that(op.acks == 3, $sformatf("GETX to S: ack count %0d, want 3", op.acks));
        continue;
      end

      // The home now holds no FWD credit of agent 1
      st = start(AOP_STORE, ag(0), x);
      wait_cycles(300);
      expect_that(!st.done, "GETX waits for the INV_ACK of the agent without a credit");
      expect_state(ag(2), x, CS_I, "the split INV reached the agents with credits");
      expect_state(ag(3), x, CS_I, "the split INV reached the agents with credits");
      expect_state(ag(1), x, CS_S, "the agent without a credit got no INV yet");
      env.ag[ag(1)].give_fwd += HELD_CREDITS;
      wait_op(st);
      expect_op(st, "DATA_E", CS_M, "GETX whose INV went out in two parts");
      expect_that(st.acks == 3, $sformatf("split INV: ack count %0d, want 3", st.acks));
      expect_state(ag(1), x, CS_I, "the rest of the INV reached agent 1");
    end
    load(ag(2), ln(1400 + HELD_CREDITS), op);
    expect_op(op, "OWNER", CS_S, "load after the split INV");
    check_no_error_logged("split INV");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // PS without a tracker, and both tag copies of a way uncorrectable
  // ---------------------------------------------------------------------
  task test_cover_recovery();
    hn_op op;
    hn_op reader;
    hn_io_op io;
    line_addr_t x;
    line_addr_t y;
    longint keys[$];
    sram_row_t now_row;
    logic [ENTRY_CW_W-1:0] p_word;
    logic [ENTRY_CW_W-1:0] ps_word;
    logic [ENTRY_CW_W-1:0] s_word;
    int bank;
    int row;
    int base;
    int chunk;
    int hits;
    bit ok;
    cfg.place_carveout(4096);
    bring_up();

    // Capture the code word of a real PS entry while an owner reply is
    // late, then write it back over the entry once the line is in S
    x = bl(90, 0);
    load(ag(0), x, op);
    locate_entry(mk(AOP_LOAD, ag(2), bl(90, 1)), bank, row, ok);
    if (ok) begin
      base = slot_of(0) * ENTRY_CW_W;
      now_row = hn_sram_inject::vif.peek(KIND_DCD, bank, row);
      p_word = now_row[base+:ENTRY_CW_W];
      cfg.out_delay[ag(0)] = 400;
      reader = start(AOP_LOAD, ag(1), x);
      wait_cycles(150);
      now_row = hn_sram_inject::vif.peek(KIND_DCD, bank, row);
      ps_word = now_row[base+:ENTRY_CW_W];
      expect_that(ps_word != p_word, "the PS entry reached the directory-cache row");
      wait_op(reader);
      expect_op(reader, "OWNER", CS_S, "GETS to P with a late owner reply");
      cfg.out_delay[ag(0)] = 0;
      wait_idle();

      now_row = hn_sram_inject::vif.peek(KIND_DCD, bank, row);
      s_word  = now_row[base+:ENTRY_CW_W];
      expect_that(s_word != ps_word, "the entry left PS once the owner replied");
      hn_model_set_option(HN_OPT_RECOVERY, 1);
      for (int b = 0; b < ENTRY_CW_W; b++) begin
        if (s_word[b] != ps_word[b]) inj.flip_now(KIND_DCD, bank, row, base + b);
      end
      load(ag(3), x, op);
      expect_op(op, "DATA_E", CS_E, "GETS to a line in PS without a tracker");
      expect_state(ag(0), x, CS_I, "recovery recalled the sharers");
      expect_state(ag(1), x, CS_I, "recovery recalled the sharers");
      load(ag(2), bl(90, 2), op);
      expect_op(op, "DATA_E", CS_E, "a neighbour entry after the recovery");
      hn_model_set_option(HN_OPT_RECOVERY, 0);
    end

    // A block filled by an I/O read of a line in I stays clean, so when
    // both tag copies of its way go bad the way can be dropped and filled
    // again from memory
    load(ag(3), bl(70, 0), op);
    y = bl(70 + longint'(cfg.sets), 0);
    inj.snap(KIND_TAG);
    io = io_read(y, 1, 2);
    io_wait(io);
    expect_that(io.resp == AXI_RESP_OKAY, "I/O read that fills the block answered OKAY");
    wait_idle();
    inj.changed(KIND_TAG, keys);
    ok = (keys.size() == 2) && (inj.addr_of(keys[0]) == inj.addr_of(keys[1])) &&
        (inj.unit_of(keys[0]) != inj.unit_of(keys[1]));
    expect_that(ok, $sformatf(
                "%0d tag rows changed with one allocation, want one in each copy", keys.size()));
    if (ok) begin
      row   = inj.addr_of(keys[0]);
      chunk = -1;
      hits  = 0;
      for (int w = 0; w < WAYS; w++) begin
        sram_row_t was;
        was = inj.snap_rows[inj.key(KIND_TAG, 0, row)];
        now_row = hn_sram_inject::vif.peek(KIND_TAG, 0, row);
        if (was[w*TAG_CW_W+:TAG_CW_W] !== now_row[w*TAG_CW_W+:TAG_CW_W]) begin
          chunk = w;
          hits++;
        end
      end
      expect_that(hits == 1, $sformatf("allocation changed %0d tag code words, want 1", hits));
      if (hits == 1) begin
        clear_log();
        mark_counts();
        for (int copy = 0; copy < 2; copy++) begin
          inj.flip_now(KIND_TAG, copy, row, chunk * TAG_CW_W + 3 + copy);
          inj.flip_now(KIND_TAG, copy, row, chunk * TAG_CW_W + 17 + copy);
        end
        load(ag(4), bl(70 + longint'(cfg.sets), 1), op);
        expect_op(op, "DATA_E", CS_E, "GETS through a way whose tag copies are both bad");
        wait_idle();
        expect_count(ERR_FATAL, 1, 1, "both tag copies of a way uncorrectable");
        expect_count(ERR_UNCORR, 0, 0, "both tag copies of a way uncorrectable");
        expect_status(bit_of(ERR_FATAL), ERR_ALL, "both tag copies of a way uncorrectable");
        load(ag(5), y, op);
        expect_op(op, "DATA_E", CS_E, "the dropped block's entries came back from memory");
        load(ag(5), bl(70, 0), op);
        expect_op(op, "OWNER", CS_S, "the other block of the set is untouched");
      end
    end
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Reset with transfers in flight
  // ---------------------------------------------------------------------
  function string channel_name(int ch);
    case (ch)
      CH_REQ: return "REQ";
      CH_FWD: return "FWD";
      CH_RSP_OUT: return "RSP out";
      CH_MEM_W: return "memory W";
      CH_IO_W: return "I/O W";
      CH_IO_AR: return "I/O AR";
      CH_MEM_AW: return "memory AW";
      CH_DAT_IN: return "DATA in";
      default: return "I/O B";
    endcase
  endfunction

  function bit io_write_open();
    foreach (env.io.wr_out[id]) if (env.io.wr_out[id].size() > 0) return 1;
    return 0;
  endfunction

  // DATA in valid at the falling edge before
  bit dat_in_was;

  // Seen at a falling edge. The outbound readies are held low, so a valid
  // the home showed in the cycle before is still up. DATA in cannot be held
  // from here, so it counts once it has been valid at two edges in a row,
  // which puts it in flight at the reset edge however the reset lines up.
  function int in_flight();
    int v;
    v = 0;
    v[CH_REQ] = env.d.req_valid;
    v[CH_FWD] = env.seen.fwd_valid;
    v[CH_RSP_OUT] = env.seen.rsp_out_valid;
    v[CH_MEM_W] = env.seen.mem.wvalid;
    v[CH_MEM_AW] = env.seen.mem.awvalid;
    v[CH_IO_W] = env.d.io.wvalid;
    v[CH_IO_AR] = env.d.io.arvalid;
    v[CH_IO_B] = io_write_open();
    v[CH_DAT_IN] = env.d.dat_in_valid && dat_in_was;
    return v;
  endfunction

  function void stall_outbound(bit on);
    cfg.fwd_ready_pct = on ? 0 : 100;
    cfg.rsp_out_ready_pct = on ? 0 : 100;
    env.mem.w_ready_pct = on ? 0 : 100;
    env.mem.aw_ready_pct = on ? 0 : 100;
    env.io.r_ready_pct = on ? 0 : 100;
    env.io.b_ready_pct = on ? 0 : 100;
  endfunction

  // Channels whose valid the testbench can hold up by keeping ready low
  localparam int HELD_CHANNELS = (1 << CH_FWD) | (1 << CH_RSP_OUT) | (1 << CH_MEM_W) |
      (1 << CH_MEM_AW);

  // With held set: a write-back stopped at memory AW and W, and forwards and
  // responses stopped at the agents. Then agent traffic and I/O writes and
  // reads, which with the readies held fill the trackers and the I/O port.
  task load_channels(hn_rng r, int round, bit held);
    hn_op ops[$];
    hn_op op;
    line_addr_t x;
    if (held) begin
      x = ln(2100 + round);
      store(ag(0), x, op);
      env.mem.w_ready_pct = 0;
      env.mem.aw_ready_pct = 0;
      evict(ag(0), x, op);
      expect_op(op, "DBID", CS_I, "PUTX whose memory write is held");
      stall_outbound(1);
    end
    gen_ops(r, 6, 2000, 24, 3000, 40, 60, MIX_DEFAULT, ops);
    for (int k = 0; k < 24; k++) begin
      hn_io_op io;
      io = (k % 3 == 0) ? io_write(ln(2200 + k), k % 16, 2, 0, '1, 64'(k)) :
          io_read(ln(2200 + k), k % 16, 2);
      env.io.push(io);
    end
  endtask

  // Waits for every wanted channel at once, or after RESET_WAIT for any of
  // them, and resets the home with them in flight
  task reset_in_flight(int want, output int got);
    hn_io_op first_io;
    line_data_t mem_lines[lidx_t];
    logic [31:0] id;
    longint t0;
    int now_busy;
    t0 = env.now;
    dat_in_was = 0;
    do begin
      @(negedge vif.clk);
      now_busy = in_flight() & want;
      dat_in_was = env.d.dat_in_valid;
    end while (now_busy != want && !(env.now - t0 > RESET_WAIT && now_busy != 0) &&
               env.now - t0 < 4 * RESET_WAIT);
    got = now_busy;
    for (int ch = 0; ch < RESET_CHANNELS; ch++) begin
      if (got[ch]) $display("reset with %s in flight at cycle %0d", channel_name(ch), env.now);
    end

    first_io = io_read(ln(2001), 2, 2);
    env.post_reset_io.push_back(first_io);
    env.rst_hold = 8;
    wait_cycles(2);
    env.mem.lines(mem_lines);
    env.chk.resync(mem_lines);
    stall_outbound(0);
    repeat (6) @(negedge vif.clk);

    // first cycle after reset
    apb_read(REG_ID, id);
    expect_that(id == HN_ID, $sformatf("ID read in the first cycle after reset: %h", id));
    expect_that(!first_io.done, "no I/O read is answered before enable");
    program_home();
    sweep_and_enable();
    io_finish(first_io, "I/O read presented at reset");
    expect_that(first_io.done && first_io.resp == AXI_RESP_OKAY,
                "the I/O read presented at reset finishes after enable");
  endtask

  task test_cover_reset();
    hn_rng r;
    hn_op ops[$];
    hn_op op;
    int want;
    int got;
    int hit;
    r = new(seed * 29 + 11);
    bring_up();
    want = (1 << RESET_CHANNELS) - 1;
    hit  = 0;
    for (int round = 0; round < RESET_ROUNDS && hit != want; round++) begin
      load_channels(r, round, ((want & ~hit) & HELD_CHANNELS) != 0);
      reset_in_flight(want & ~hit, got);
      hit |= got;
    end
    for (int ch = 0; ch < RESET_CHANNELS; ch++) begin
      expect_that(hit[ch], $sformatf("a reset found %s in flight", channel_name(ch)));
    end

    // DATA in: write-backs get their DBIDs with the data kept at the
    // agents, which then send it all at once into a reset
    for (int k = 0; k < DAT_IN_WRITE_BACKS; k++) begin
      store(ag(k), ln(2300 + k), op);
      ops.push_back(op);
    end
    wait_all(ops, 20000);
    ops.delete();
    env.dat_hold = 1;
    for (int k = 0; k < DAT_IN_WRITE_BACKS; k++) begin
      op = mk(AOP_EVICT, ag(k), ln(2300 + k));
      env.push(op);
      ops.push_back(op);
    end
    wait_all(ops, 20000);
    ops.delete();
    env.dat_hold = 0;
    reset_in_flight(1 << CH_DAT_IN, got);
    expect_that(got[CH_DAT_IN], "a reset found DATA in in flight");

    // traffic after the last reset
    gen_ops(r, 8, 2000, 24, 3000, 40, 50, MIX_DEFAULT, ops);
    wait_all(ops, 400_000);
    store(ag(1), ln(2200), op);
    expect_op(op, "DATA_E", CS_M, "store to a line an I/O write had open at reset");
    finish_test();
  endtask

  // The protocol error counter preset three below the top, then five bad
  // requests: the count stops at all ones and a write clears it
  task test_cover_saturation();
    line_addr_t bad;
    logic [31:0] v;
    bring_up();
    bad = cfg.line_of(lidx_t'(cfg.dir_blocks) * 16 + 9);
    hn_sram_inject::vif.preset_protocol_count(32'hFFFF_FFFC);
    apb_read(count_reg(ERR_PROTOCOL), v);
    expect_that(v == 32'hFFFF_FFFC, $sformatf("preset count reads %h", v));
    for (int i = 0; i < 2; i++) bad_request(ag(i), bad);
    wait_cycles(8);
    apb_read(count_reg(ERR_PROTOCOL), v);
    expect_that(v == 32'hFFFF_FFFE, $sformatf("count after two more errors reads %h", v));
    for (int i = 2; i < 5; i++) bad_request(ag(i), bad);
    wait_cycles(8);
    apb_read(count_reg(ERR_PROTOCOL), v);
    expect_that(v == 32'hFFFF_FFFF, $sformatf("count past the top reads %h, want all ones", v));
    apb_read(count_reg(ERR_PROTOCOL), v);
    expect_that(v == 32'hFFFF_FFFF, $sformatf("saturated count reads %h again", v));
    apb_write(count_reg(ERR_PROTOCOL), 0);
    apb_read(count_reg(ERR_PROTOCOL), v);
    expect_that(v == 0, $sformatf("count after a write reads %h", v));
    bad_request(ag(5), bad);
    wait_cycles(8);
    apb_read(count_reg(ERR_PROTOCOL), v);
    expect_that(v == 1, $sformatf("count after one more error reads %h", v));
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "cover_io": test_cover_io();
      "cover_split": test_cover_split();
      "cover_recovery": test_cover_recovery();
      "cover_reset": test_cover_reset();
      "cover_saturation": test_cover_saturation();
      default: ;
    endcase
  endtask
endclass
