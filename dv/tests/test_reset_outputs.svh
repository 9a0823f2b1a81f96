// Valid, ready and credit outputs while i_rst_n is low, from power-up and
// from resets driven in mid-traffic
class hn_test_reset_outputs extends hn_test_base;

  localparam int ROUNDS = 3;
  localparam int RESET_CYCLES = 8;

  function new(hn_cfg c, hn_env e, virtual hn_tb_if v, string name, longint unsigned s);
    super.new(c, e, v, name, s);
  endfunction

  function bit knows(string name);
    return name inside {"reset_outputs"};
  endfunction

  function void expect_quiet(string when);
    string high;
    high = vif.active_outputs();
    expect_that(!vif.rst_n, $sformatf("%s: i_rst_n is low", when));
    expect_that(high == "", $sformatf("%s: outputs high with i_rst_n low:%s", when, high));
  endfunction

  function hn_io_op io_read(line_addr_t line, int id);
    hn_io_op op;
    op = new();
    op.id = id;
    op.beats = 2;
    op.addr = {line, 6'd0};
    return op;
  endfunction

  // Traffic on every port, a reset at a random cycle of it, and an APB read
  // and an I/O read in the first cycle after reset. In the later rounds an
  // APB access has its setup phase in the cycle before reset and its access
  // phase in the first cycle of reset.
  task reset_round(hn_rng r, int round);
    hn_op ops[$];
    hn_op after[$];
    hn_io_op first_io;
    line_data_t mem_lines[lidx_t];
    logic [31:0] id;
    bit apb;
    string when;
    apb = round > 0;
    gen_ops(r, 20, 2000, 24, 3000, 40, 50, MIX_AMO, ops);
    for (int k = 0; k < 12; k++) env.io.push(io_read(ln(2000 + longint'(r.below(24))), k));
    wait_cycles(r.range(20, 1500));

    first_io = io_read(ln(2001), 3);
    @(negedge vif.clk);
    env.post_reset_io.push_back(first_io);
    env.rst_hold = RESET_CYCLES;
    if (apb) begin
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = REG_ID;
    end

    // i_rst_n falls at the next edge: half a cycle after it, then at the
    // end of that first cycle, and in every later cycle of reset
    @(negedge vif.clk);
    when = $sformatf("round %0d, first cycle of reset (cycle %0d)", round, env.now);
    expect_quiet(when);
    if (apb) vif.penable = 1'b1;
    @(posedge vif.clk);
    expect_quiet({when, ", before its closing edge"});
    for (int c = 2; c < RESET_CYCLES; c++) begin
      @(negedge vif.clk);
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      expect_quiet($sformatf("round %0d, cycle %0d of reset", round, c));
      if (c == 2) begin
        env.mem.lines(mem_lines);
        env.chk.resync(mem_lines);
      end
    end

    // first cycle after reset
    apb_read(REG_ID, id);
    expect_that(id == HN_ID, $sformatf(
                "round %0d: ID read in the first cycle after reset: %h", round, id));
    expect_that(!first_io.done, $sformatf("round %0d: no I/O read is answered before enable", round));
    program_home();
    sweep_and_enable();
    while (!first_io.done && env.now < test_cycle_limit) @(posedge vif.clk);
    expect_that(first_io.done && first_io.resp == AXI_RESP_OKAY, $sformatf(
                "round %0d: the I/O read presented after reset finishes after enable", round));
    gen_ops(r, 4, 2000, 24, 3000, 40, 50, MIX_DEFAULT, after);
    wait_all(after, 400_000);
  endtask

  task test_reset_outputs();
    hn_rng r;
    r = new(seed * 41 + 23);

    // the first edge samples what the outputs showed since power-up
    @(posedge vif.clk);
    expect_quiet("at power-up, before the first clock edge");

    bring_up();
    stress_settings(r);
    for (int round = 0; round < ROUNDS; round++) reset_round(r, round);
    finish_test();
  endtask

  task run_named(string name);
    case (name)
      "reset_outputs": test_reset_outputs();
      default: ;
    endcase
  endtask
endclass
