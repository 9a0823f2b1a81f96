// Atomics on a line that its owner holds dirty, with the line or the operand
// poisoned
class hn_test_atomic_dirty extends hn_test_errors;

  localparam int STORE_DWORD = 6;
  localparam logic [63:0] STORE_VALUE = 64'h0123_4567_89AB_CDEF;
  localparam int ATOMIC_DWORD = 3;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"atomic_poison_dirty"};
  endfunction

  function beat_t beat_of(line_data_t d, int b);
    return d[b*BEAT_W+:BEAT_W];
  endfunction

  // Agent 0 takes line x with GETX (memory poisons beat 0 when poison_line),
  // stores into beat 1 and holds M. Agent 1's ADD on beat 0 recalls the
  // dirty line, with its OPERAND poisoned when poison_operand, and agent 2
  // then reads the line from memory.
  task dirty_round(line_addr_t x, bit poison_line, bit poison_operand, string what);
    hn_op st;
    hn_op am;
    hn_op rd;
    axi_addr_t a;
    lidx_t l;
    line_data_t owned;
    line_data_t want;
    line_data_t got;
    int writes;
    a = line_byte_addr(x);
    l = line_index(x);

    // A poisoned line or result leaves the checker's data compare out for
    // this line, so the round compares the bytes itself
    if (poison_line) begin
      env.mem.poison_beat[a] = 1;
      env.chk.poisoned[l] = 1;
    end
    if (poison_operand) env.chk.poisoned[l] = 1;

    st = mk(AOP_STORE, ag(0), x);
    st.dword = dword_idx_t'(STORE_DWORD);
    st.value = STORE_VALUE;
    do_op(st);
    expect_op(st, "DATA_E", CS_M, $sformatf("%s: GETX and store", what));
    expect_that(st.poison == poison_line, $sformatf(
                "%s: DATA_E poisoned %0d, want %0d", what, st.poison, poison_line));

    // from here on memory returns only what was written to it
    env.mem.poison_beat.delete(a);
    owned = env.ag[ag(0)].dat[x];
    writes = env.mem.n_aw_to.exists(a) ? env.mem.n_aw_to[a] : 0;

    if (poison_line) env.ag[ag(0)].poison_wb_beat = 0;
    if (poison_operand) env.ag[ag(1)].poison_operand = 1;
    am = mk(AOP_ATOMIC, ag(1), x);
    am.amo = AMO_ADD;
    am.dword = dword_idx_t'(ATOMIC_DWORD);
    am.value = 64'd1;
    do_op(am);
    expect_op(am, "ATOMIC_RESULT", CS_I, $sformatf("%s: atomic", what));
    expect_state(ag(0), x, CS_I, $sformatf("%s: the owner was recalled", what));
    if (poison_line) begin
      expect_that(am.poison, $sformatf("%s: ATOMIC_RESULT marked as poisoned", what));
    end else if (!am.poison) begin
      expect_that(am.result == owned[ATOMIC_DWORD*64+:64], $sformatf(
                  "%s: old value %h, the owner held %h", what, am.result,
                  owned[ATOMIC_DWORD*64+:64]));
    end
    wait_idle();

    // what memory holds after the atomic
    got = env.mem.read_line(a);
    expect_that((env.mem.n_aw_to.exists(a) ? env.mem.n_aw_to[a] : 0) > writes, $sformatf(
                "%s: no memory write of the line after the owner's RECALL_DATA", what));
    expect_that(beat_of(got, 1) == beat_of(owned, 1), $sformatf(
                "%s: memory beat 1 is %h, the owner's dirty beat 1 is %h", what, beat_of(got, 1),
                beat_of(owned, 1)));
    expect_that(!env.mem.mem_poison.exists(a + 32), $sformatf(
                "%s: memory beat 1 written with WUSER", what));
    if (poison_line) begin
      expect_that(got == owned, $sformatf(
                  "%s: memory holds %h, want the recalled line %h unchanged", what, got, owned));
      expect_that(env.mem.mem_poison.exists(a), $sformatf(
                  "%s: memory beat 0 written without WUSER", what));
    end else if (!poison_operand) begin
      want = owned;
      want[ATOMIC_DWORD*64+:64] = owned[ATOMIC_DWORD*64+:64] + 64'd1;
      expect_that(got == want, $sformatf("%s: memory holds %h, want %h", what, got, want));
    end

    // a third agent reads the store
    load(ag(2), x, rd);
    expect_op(rd, "DATA_E", CS_E, $sformatf("%s: GETS after the atomic", what));
    if (!poison_operand) begin
      expect_that(rd.poison == poison_line, $sformatf(
                  "%s: GETS data poisoned %0d, want %0d", what, rd.poison, poison_line));
    end
    if (rd.done && !rd.error && env.ag[ag(2)].dat.exists(x)) begin
      got = env.ag[ag(2)].dat[x];
      expect_that(got[STORE_DWORD*64+:64] == STORE_VALUE, $sformatf(
                  "%s: GETS reads %h in dword %0d, the store wrote %h", what,
                  got[STORE_DWORD*64+:64], STORE_DWORD, STORE_VALUE));
      expect_that(beat_of(got, 1) == beat_of(owned, 1), $sformatf(
                  "%s: GETS beat 1 is %h, want %h", what, beat_of(got, 1), beat_of(owned, 1)));
    end
  endtask

  task test_atomic_poison_dirty();
    bring_up();
    dirty_round(ln(1500), 0, 0, "atomic on a dirty line");
    dirty_round(ln(1501), 1, 0, "poisoned atomic on a dirty line");
    dirty_round(ln(1502), 0, 1, "atomic with a poisoned operand on a dirty line");
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "atomic_poison_dirty": test_atomic_poison_dirty();
      default: ;
    endcase
  endtask
endclass
