// Timeout records of trackers held in known waits
class hn_test_phase extends hn_test_base;

  // ERR_INFO operation codes of a timeout record
  localparam int TOP_GETS = 0;
  localparam int TOP_GET_INSTR = 1;
  localparam int TOP_PUTX = 4;
  localparam int TOP_IO_READ = 7;

  // ERR_INFO phase codes
  localparam int PHASE_CHAIN = 0;
  localparam int PHASE_OWNER_REPLY = 4;
  localparam int PHASE_COMP_ACK = 6;
  localparam int PHASE_DATA = 7;
  localparam int PHASE_MEMORY_WRITE = 10;

  localparam logic [31:0] ERR_ALL = 32'h7F;
  localparam logic [31:0] ERR_FIRST_VALID = 32'h100;
  localparam int TIMEOUT_KIND = 6;

  localparam int TIMEOUT_UNITS = 2;
  localparam int TIMEOUT_UNIT_CYCLES = 256;
  // The shared prescaler may tick right after allocation, so a tracker can
  // expire one period early. Every hold is in place before then, or the
  // expected phase would not be defined.
  localparam int EARLIEST_EXPIRY = (TIMEOUT_UNITS - 1) * TIMEOUT_UNIT_CYCLES;
  // A tracker expires within one prescaler period past its timeout, is
  // found within eight cycles and reaches the log two cycles later
  localparam int RECORD_BOUND = (TIMEOUT_UNITS + 1) * TIMEOUT_UNIT_CYCLES + 64;
  // Holds outlast every record the test waits for while they are on
  localparam int AGENT_HOLD = 3000;
  localparam int MEMORY_HOLD = 1500;

  logic [31:0] timeout_base;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"timeout_phase"};
  endfunction

  // Agent numbers, folded into a reduced build
  function int ag(int i);
    return i % cfg.agents;
  endfunction

  // Error log
  task clear_log();
    apb_write(REG_ERR_STATUS, ERR_ALL);
    apb_write(REG_ERR_FIRST, ERR_FIRST_VALID);
    apb_write(REG_ERR_LOST, 0);
  endtask

  function logic [APB_ADDR_W-1:0] timeout_count_reg();
    return REG_ERR_COUNT0 + APB_ADDR_W'(4 * TIMEOUT_KIND);
  endfunction

  task start_case(string what);
    wait_idle();
    apb_write(REG_TIMEOUT, 0);
    clear_log();
    apb_read(timeout_count_reg(), timeout_base);
    $display("case: %s", what);
  endtask

  // The log after the holds have gone: only timeouts, each one recorded
  task end_case(int records, string what);
    logic [31:0] v;
    apb_write(REG_TIMEOUT, 0);
    wait_idle();
    apb_read(timeout_count_reg(), v);
    expect_that(int'(v - timeout_base) == records, $sformatf(
                "%s: TIMEOUT count went up by %0d, want %0d", what, v - timeout_base, records));
    apb_read(REG_ERR_STATUS, v);
    expect_that(v == (32'(1) << TIMEOUT_KIND), $sformatf(
                "%s: ERR_STATUS %h, want the TIMEOUT bit alone", what, v));
    apb_read(REG_ERR_LOST, v);
    expect_that(v == 0, $sformatf("%s: ERR_LOST %0d, want every timeout recorded", what, v));
  endtask

  // Until ERR_FIRST holds a record, from the cycle the request started
  task wait_record(longint t_start, string what);
    logic [31:0] f;
    do begin
      wait_cycles(8);
      apb_read(REG_ERR_FIRST, f);
    end while ((f & ERR_FIRST_VALID) == 0 && env.now - t_start < RECORD_BOUND);
    expect_that((f & ERR_FIRST_VALID) != 0, $sformatf(
                "%s: no timeout recorded within %0d cycles of the request", what, RECORD_BOUND));
  endtask

  // The whole record: ERR_FIRST, ERR_INFO and ERR_ADDR. A tracker id below
  // zero is not known here, so the caller checks the returned one.
  task check_record(int operation, int phase, int trk, line_addr_t line, string what,
                    output int got_trk);
    logic [31:0] f;
    logic [31:0] info;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] want;
    logic [63:0] addr;

    apb_read(REG_ERR_FIRST, f);
    expect_that(f == (ERR_FIRST_VALID | 32'(TIMEOUT_KIND)), $sformatf(
                "%s: ERR_FIRST %h, want a valid TIMEOUT record without overflow", what, f));

    apb_read(REG_ERR_INFO, info);
    got_trk = int'(info[5:0]);
    want = {16'h0, 4'(operation), 4'(phase), 2'b00, 6'(trk < 0 ? got_trk : trk)};
    expect_that(info == want, $sformatf(
                "%s: ERR_INFO %h (operation %0d, phase %0d, tracker %0d), want %h",
                what,
                info,
                info[15:12],
                info[11:8],
                info[5:0],
                want
                ));

    apb_read(REG_ERR_ADDR_LO, lo);
    apb_read(REG_ERR_ADDR_HI, hi);
    addr = {hi, lo};
    expect_that(addr == 64'(line), $sformatf("%s: ERR_ADDR %h, want %h", what, addr, line));
  endtask

  function void expect_held_in_time(longint t_start, longint t_held, string what);
    expect_that(t_held - t_start < EARLIEST_EXPIRY, $sformatf(
                "%s: the hold took effect %0d cycles after the request, want under %0d",
                what,
                t_held - t_start,
                EARLIEST_EXPIRY
                ));
  endfunction

  task wait_io(hn_io_op op, string what);
    longint t0;
    t0 = env.now;
    while (!op.done && env.now - t0 < longint'(cfg.watchdog)) @(posedge vif.clk);
    expect_that(op.done && op.resp == AXI_RESP_OKAY, $sformatf(
                "%s: I/O read done %0d response %0d", what, op.done, op.resp));
  endtask

  task test_timeout_phase();
    hn_op op;
    hn_op held;
    hn_op chained;
    hn_io_op io;
    line_addr_t a;
    line_addr_t b;
    line_addr_t y;
    line_addr_t d;
    longint t0;
    longint reads;
    int held_trk;
    int got;
    int save_min;
    int save_max;
    bring_up();

    // GETS whose COMP_ACK is held, then an I/O read of a line of the same
    // directory block whose memory data is held
    a = ln(1600);
    b = ln(1601);
    load(ag(5), ln(1602), op);
    start_case("COMP_ACK and memory data held");
    apb_write(REG_TIMEOUT, TIMEOUT_UNITS);
    cfg.out_delay[ag(1)] = AGENT_HOLD;
    t0 = env.now;
    held = start(AOP_LOAD, ag(1), a);
    wait_op(held);
    cfg.out_delay[ag(1)] = 0;
    expect_op(held, "DATA_E", CS_E, "GETS with COMP_ACK held");
    expect_held_in_time(t0, held.t_done, "GETS with COMP_ACK held");
    wait_record(t0, "GETS with COMP_ACK held");
    check_record(TOP_GETS, PHASE_COMP_ACK, held.trk, a, "GETS with COMP_ACK held", got);
    held_trk = got;

    apb_write(REG_ERR_FIRST, ERR_FIRST_VALID);
    save_min = env.mem.rd_lat_min;
    save_max = env.mem.rd_lat_max;
    env.mem.rd_lat_min = MEMORY_HOLD;
    env.mem.rd_lat_max = MEMORY_HOLD;
    reads = env.mem.n_ar;
    io = new();
    io.id = 1;
    io.beats = 2;
    io.addr = {b, 6'd0};
    t0 = env.now;
    env.io.push(io);
    while (env.mem.n_ar == reads && env.now - t0 < RECORD_BOUND) @(posedge vif.clk);
    env.mem.rd_lat_min = save_min;
    env.mem.rd_lat_max = save_max;
    expect_that(env.mem.n_ar == reads + 1, $sformatf(
                "I/O read with memory data held: %0d memory reads, want 1", env.mem.n_ar - reads));
    expect_held_in_time(t0, env.now, "I/O read with memory data held");
    wait_record(t0, "I/O read with memory data held");
    check_record(TOP_IO_READ, PHASE_DATA, -1, b, "I/O read with memory data held", got);
    expect_that(got != held_trk, $sformatf(
                "I/O read with memory data held: tracker %0d is the held GETS's own", got));
    wait_io(io, "I/O read with memory data held");
    end_case(2, "COMP_ACK and memory data held");

    // GETS to a line in P whose owner holds its ACCEPTS, then a GET_INSTR
    // chained behind it
    y = ln(1620);
    load(ag(0), y, op);
    expect_op(op, "DATA_E", CS_E, "owner's GETS");
    start_case("owner reply held, and a request chained behind it");
    apb_write(REG_TIMEOUT, TIMEOUT_UNITS);
    cfg.out_delay[ag(0)] = AGENT_HOLD;
    t0 = env.now;
    held = start(AOP_LOAD, ag(1), y);
    wait_op(held);
    cfg.out_delay[ag(0)] = 0;
    expect_op(held, "OWNER", CS_S, "GETS with the owner reply held");
    expect_held_in_time(t0, held.t_done, "GETS with the owner reply held");
    wait_record(t0, "GETS with the owner reply held");
    check_record(TOP_GETS, PHASE_OWNER_REPLY, held.trk, y, "GETS with the owner reply held", got);
    held_trk = got;

    apb_write(REG_ERR_FIRST, ERR_FIRST_VALID);
    t0 = env.now;
    chained = start(AOP_IFETCH, ag(2), y);
    wait_record(t0, "GET_INSTR chained behind the held GETS");
    check_record(TOP_GET_INSTR, PHASE_CHAIN, -1, y, "GET_INSTR chained behind the held GETS", got);
    expect_that(got != held_trk, $sformatf(
                "GET_INSTR chained behind the held GETS: tracker %0d is its predecessor's", got));
    wait_op(chained);
    expect_op(chained, "DATA_S", CS_S, "GET_INSTR chained behind the held GETS");
    expect_that(chained.trk == got, $sformatf(
                "GET_INSTR chained behind the held GETS: recorded tracker %0d, its fill names %0d",
                got,
                chained.trk
                ));
    expect_state(ag(0), y, CS_S, "the owner keeps S");
    end_case(2, "owner reply held, and a request chained behind it");

    // PUTX whose write-back data is held
    d = ln(1640);
    store(ag(3), d, op);
    expect_op(op, "DATA_E", CS_M, "store before the PUTX");
    start_case("PUTX data held");
    apb_write(REG_TIMEOUT, TIMEOUT_UNITS);
    cfg.out_delay[ag(3)] = AGENT_HOLD;
    t0 = env.now;
    held = start(AOP_EVICT, ag(3), d);
    wait_op(held);
    cfg.out_delay[ag(3)] = 0;
    expect_that(held.done && !held.error && held.how == "DBID", $sformatf(
                "PUTX with its data held: answered with %s", held.how));
    expect_held_in_time(t0, held.t_done, "PUTX with its data held");
    wait_record(t0, "PUTX with its data held");
    check_record(TOP_PUTX, PHASE_MEMORY_WRITE, held.trk, d, "PUTX with its data held", got);
    end_case(1, "PUTX data held");
    load(ag(4), d, op);
    expect_op(op, "DATA_E", CS_E, "GETS after the late write-back");

    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "timeout_phase": test_timeout_phase();
      default: ;
    endcase
  endtask
endclass
