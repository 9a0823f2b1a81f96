// Unit test of pvh_atomic: random atomics on lines held by a slot model,
// with back-pressure on the slot read and the result, poison, stray and
// duplicate operands, orders held back as by a recovery, the error log and
// counts, and a reset in mid-traffic.
module tb_atomic;
  import pvh_pkg::*;

  parameter int unsigned AGENTS = FULL_AGENTS;
  parameter int unsigned TRACKERS = FULL_TRACKERS;
  parameter int unsigned ATOMICS = 3000;

  // An order held back this long stands for a broadcast recovery between
  // the operand and the look-up that orders the atomic
  localparam int unsigned HOLD_MIN = 150;
  localparam int unsigned HOLD_SPAN = 250;

  class rng_t;
    logic [63:0] state;
    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
    endfunction
    function logic [63:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction
    function int unsigned below(int unsigned n);
      return (n == 0) ? 0 : int'(next() % 64'(n));
    endfunction
    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic                      opnd_valid;
  dat_msg_t                  opnd;
  logic       [TRACKERS-1:0] opnd_expect;
  logic                      go_valid;
  amo_go_t                   go;
  logic                      rd_valid;
  logic                      rd_ready;
  trk_t                      rd_trk;
  logic                      rd_beat;
  logic                      rd_data_valid;
  beat_t                     rd_data;
  logic                      rd_poison;
  logic                      wr_valid;
  trk_t                      wr_trk;
  dword_idx_t                wr_dword;
  logic                      wr_en;
  logic       [        63:0] wr_data;
  logic                      res_valid;
  logic                      res_ready;
  dat_msg_t                  res;
  logic       [TRACKERS-1:0] evt_operand;
  logic       [TRACKERS-1:0] evt_alu;
  err_evt_t                  err;
  err_cnt_t                  err_cnt;

  pvh_atomic #(
      .TRACKERS(TRACKERS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_opnd_valid   (opnd_valid),
      .i_opnd         (opnd),
      .i_opnd_expect  (opnd_expect),
      .i_go_valid     (go_valid),
      .i_go           (go),
      .o_rd_valid     (rd_valid),
      .i_rd_ready     (rd_ready),
      .o_rd_trk       (rd_trk),
      .o_rd_beat      (rd_beat),
      .i_rd_data_valid(rd_data_valid),
      .i_rd_data      (rd_data),
      .i_rd_poison    (rd_poison),
      .o_wr_valid     (wr_valid),
      .o_wr_trk       (wr_trk),
      .o_wr_dword     (wr_dword),
      .o_wr_en        (wr_en),
      .o_wr_data      (wr_data),
      .o_res_valid    (res_valid),
      .i_res_ready    (res_ready),
      .o_res          (res),
      .o_evt_operand  (evt_operand),
      .o_evt_alu      (evt_alu),
      .o_err          (err),
      .o_err_cnt      (err_cnt)
  );

  // ---------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------
  typedef enum int {
    A_IDLE,
    A_WAIT,  // the tracker waits for the operand
    A_OPERAND,  // operand sent, event pending
    A_READY,  // operand in, order not yet given
    A_ORDERED,  // waiting for the slot read
    A_READ,  // read accepted, waiting for the write
    A_WRITTEN,  // waiting for the result
    A_SENT  // result sent, event pending
  } phase_e;

  typedef struct {
    phase_e      phase;
    logic [63:0] operand;
    logic [63:0] compare;
    logic        opnd_poison;
    amo_op_e     amo;
    dword_idx_t  dword;
    agent_t      src;
    txn_t        txn;
    logic [63:0] old;
    logic        poison;
    int          wait_until;
    bit          held;
  } amo_t;

  amo_t        job            [TRACKERS];
  logic [63:0] line           [TRACKERS] [8];
  logic [ 1:0] line_poison    [TRACKERS];
  int          in_store;
  bit          exp_evt_operand[TRACKERS];
  bit          opnd_taken     [TRACKERS];  // operand event due in the next cycle
  bit          exp_evt_alu    [TRACKERS];
  bit          rd_return;
  trk_t        rd_return_trk;
  bit          rd_return_beat;
  logic [15:0] exp_info       [$];  // protocol records due, in order
  bit          opnd_real;  // the beat driven is its tracker's operand
  int          n_err_events;
  int          n_err_counted;
  int          n_held;
  int          n_stray_src;
  int          n_stray_other;
  int          n_dup;
  int          errors;
  int          cycle;
  int          started;
  int          finished;
  int          n_poisoned;
  int          n_cas_hit;
  int          n_resets;
  int          stall_rd_pct;
  int          stall_res_pct;
  bit          traffic_on;
  bit          pause_new;
  rng_t        rng;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [63:0] alu(amo_op_e op, logic [63:0] old, logic [63:0] operand,
                                      logic [63:0] compare);
    longint signed old_s = old;
    longint signed opnd_s = operand;
    case (op)
      AMO_ADD:  return old + operand;
      AMO_SWAP: return operand;
      AMO_CAS:  return (old == compare) ? operand : old;
      AMO_SMIN: return (old_s <= opnd_s) ? old : operand;
      AMO_SMAX: return (old_s >= opnd_s) ? old : operand;
      AMO_UMIN: return (old <= operand) ? old : operand;
      AMO_UMAX: return (old >= operand) ? old : operand;
      default:  return old;
    endcase
  endfunction

  function automatic logic [63:0] pick_value();
    case (rng.below(
        6
    ))
      0: return 64'h0;
      1: return 64'hFFFF_FFFF_FFFF_FFFF;
      2: return 64'h8000_0000_0000_0000;
      3: return 64'h7FFF_FFFF_FFFF_FFFF;
      4: return 64'(rng.below(8));
      default: return rng.next();
    endcase
  endfunction

  task automatic model_reset();
    for (int t = 0; t < TRACKERS; t++) begin
      job[t].phase = A_IDLE;
      exp_evt_operand[t] = 0;
      opnd_taken[t] = 0;
      exp_evt_alu[t] = 0;
    end
    in_store  = 0;
    rd_return = 0;
    exp_info.delete();
  endtask

  // A tracker waits for an operand from its requester until the operand
  // event, as the trackers report it beside each beat
  task automatic set_expect();
    for (int t = 0; t < TRACKERS; t++) begin
      opnd_expect[t] = (job[t].phase inside {A_WAIT, A_OPERAND}) && (job[t].src == opnd.src);
    end
  endtask

  // A refused beat is logged with the reason, the agent and the tracker
  task automatic expect_refusal(logic [3:0] why);
    exp_info.push_back({why, opnd.src, opnd.trk});
    n_err_events++;
  endtask

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------
  task automatic drive();
    opnd_valid = 0;
    opnd = dat_msg_t'({$bits(dat_msg_t) / 64 + 1{rng.next()}});
    go_valid = 0;
    go = amo_go_t'(rng.next());
    rd_ready = !rng.chance(stall_rd_pct);
    res_ready = !rng.chance(stall_res_pct);
    rd_data_valid = rd_return;
    rd_data = {rng.next(), rng.next(), rng.next(), rng.next()};
    rd_poison = rng.chance(50);
    if (rd_return) begin
      for (int w = 0; w < 4; w++) rd_data[w*64+:64] = line[rd_return_trk][rd_return_beat*4+w];
      rd_poison = line_poison[rd_return_trk][rd_return_beat];
    end
    rd_return = 0;
    opnd_real = 0;
    set_expect();
    if (!traffic_on) return;

    // New atomic: a fresh line in the slot, and its tracker waits for the
    // operand from the requester
    if (in_store < AMO_CAP && started < ATOMICS && !pause_new && rng.chance(30)) begin
      trk_t t = trk_t'(rng.below(TRACKERS));
      if (job[t].phase == A_IDLE) begin
        for (int w = 0; w < 8; w++) line[t][w] = pick_value();
        line_poison[t] = rng.chance(4) ? 2'(1 + rng.below(3)) : 2'b00;
        job[t].operand = pick_value();
        job[t].compare = rng.chance(50) ? line[t][rng.below(8)] : pick_value();
        job[t].opnd_poison = rng.chance(3);
        job[t].src = agent_t'(rng.below(AGENTS));
        job[t].phase = A_WAIT;
        job[t].wait_until = cycle + int'(rng.below(8));
        in_store++;
        started++;
      end
    end

    // Operand beat of a waiting tracker
    begin
      int first = int'(rng.below(TRACKERS));
      for (int i = 0; i < TRACKERS && !opnd_valid; i++) begin
        trk_t t = trk_t'((first + i) % TRACKERS);
        if (job[t].phase == A_WAIT && job[t].wait_until <= cycle) begin
          job[t].phase = A_OPERAND;
          opnd_valid = 1;
          opnd_real = 1;
          opnd.op = DAT_OPERAND;
          opnd.trk = t;
          opnd.src = job[t].src;
          opnd.poison = job[t].opnd_poison;
          opnd.data[63:0] = job[t].operand;
          opnd.data[127:64] = job[t].compare;
        end
      end
    end

    // A stray operand: to a tracker that waits for another agent's, to one
    // whose operand is in, to an idle one or past the build's trackers. Only
    // a beat from the requester while the operand event is still pending
    // passes the trackers, and the store finds it a duplicate.
    if (!opnd_valid && rng.chance(2)) begin
      int t = int'(rng.below(64));
      int first = int'(rng.below(TRACKERS));
      if (rng.chance(50)) begin
        for (int i = 0; i < TRACKERS; i++) begin
          int u = (first + i) % TRACKERS;
          if (job[u].phase == A_WAIT) t = u;
        end
        for (int i = 0; i < TRACKERS; i++) begin
          int u = (first + i) % TRACKERS;
          if (job[u].phase == A_OPERAND) t = u;
        end
      end
      opnd_valid = 1;
      opnd.op = DAT_OPERAND;
      opnd.trk = trk_t'(t);
      opnd.src = agent_t'(rng.below(AGENTS));
      if (t < TRACKERS && job[t].phase == A_OPERAND && rng.chance(50)) opnd.src = job[t].src;
      if (t < TRACKERS && job[t].phase == A_WAIT && opnd.src == job[t].src)
        opnd.src = agent_t'((int'(opnd.src) + 1) % AGENTS);
      if (t < TRACKERS && job[t].phase == A_OPERAND && opnd.src == job[t].src) begin
        expect_refusal(4'd2);
        n_dup++;
      end else begin
        expect_refusal(4'd4);
        if (t < TRACKERS && job[t].phase inside {A_WAIT, A_OPERAND}) n_stray_src++;
        else n_stray_other++;
      end
    end
    set_expect();

    // Execution order once the operand is in
    for (int i = 0; i < 4 && !go_valid; i++) begin
      trk_t t = trk_t'(rng.below(TRACKERS));
      if (job[t].phase == A_READY && job[t].wait_until <= cycle) begin
        go_valid = 1;
        go.trk = t;
        go.amo = amo_op_e'(rng.below(7));
        go.dword = dword_idx_t'(rng.below(8));
        go.src = job[t].src;
        go.txn = txn_t'(rng.next());
        job[t].amo = go.amo;
        job[t].dword = go.dword;
        job[t].txn = go.txn;
        job[t].phase = A_ORDERED;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Checks, sampled before the rising edge
  // ---------------------------------------------------------------------
  task automatic check_cycle();
    for (int t = 0; t < TRACKERS; t++) begin
      if (evt_operand[t] != exp_evt_operand[t]) fail($sformatf("evt_operand[%0d] wrong", t));
      if (evt_alu[t] != exp_evt_alu[t]) fail($sformatf("evt_alu[%0d] wrong", t));
      if (exp_evt_operand[t]) begin
        job[t].phase = A_READY;
        job[t].held = rng.chance(4);
        job[t].wait_until = cycle + int'(rng.below(6));
        if (job[t].held) job[t].wait_until += int'(HOLD_MIN + rng.below(HOLD_SPAN));
      end
      if (exp_evt_alu[t]) begin
        job[t].phase = A_IDLE;
        finished++;
      end
      exp_evt_operand[t] = opnd_taken[t];
      opnd_taken[t] = 0;
      exp_evt_alu[t] = 0;
    end

    if (err.valid) begin
      if (exp_info.size() == 0) fail("unexpected error event");
      else begin
        logic [15:0] want = exp_info.pop_front();
        if (err.kind != ERR_PROTOCOL) fail("error event of the wrong type");
        if (err.info != want) fail($sformatf("error info %h, expected %h", err.info, want));
      end
    end

    // One protocol error at most a cycle here, so the count follows the log
    for (int k = 0; k < ERR_TYPES; k++) begin
      int want = (k == int'(ERR_PROTOCOL) && err.valid) ? 1 : 0;
      if (int'(err_cnt[k]) != want)
        fail($sformatf("error count of type %0d is %0d, expected %0d", k, err_cnt[k], want));
      n_err_counted += int'(err_cnt[k]);
    end

    if (opnd_valid && opnd_real) opnd_taken[opnd.trk] = 1;

    // Slot read
    if (rd_valid && rd_ready) begin
      trk_t t = rd_trk;
      if (job[t].phase != A_ORDERED) fail($sformatf("read of trk %0d without an order", t));
      else if (rd_beat != job[t].dword[2]) fail($sformatf("read of trk %0d: wrong beat", t));
      else begin
        job[t].phase = A_READ;
        job[t].old = line[t][job[t].dword];
        job[t].poison = line_poison[t][job[t].dword[2]] || job[t].opnd_poison;
        rd_return = 1;
        rd_return_trk = t;
        rd_return_beat = rd_beat;
      end
    end

    // Slot write
    if (wr_valid) begin
      trk_t t = wr_trk;
      if (job[t].phase != A_READ) fail($sformatf("write of trk %0d out of order", t));
      else begin
        logic [63:0] want = alu(job[t].amo, job[t].old, job[t].operand, job[t].compare);
        if (wr_dword != job[t].dword) fail($sformatf("write of trk %0d: wrong word", t));
        if (wr_en != !job[t].poison) fail($sformatf("write of trk %0d: enable wrong", t));
        if (!job[t].poison && wr_data != want)
          fail($sformatf(
               "trk %0d %s: old %h operand %h compare %h gave %h, expected %h",
               t,
               job[t].amo.name(),
               job[t].old,
               job[t].operand,
               job[t].compare,
               wr_data,
               want
               ));
        if (job[t].amo == AMO_CAS && job[t].old == job[t].compare) n_cas_hit++;
        if (job[t].held) n_held++;
        if (job[t].poison) n_poisoned++;
        if (wr_en) line[t][wr_dword] = wr_data;
        job[t].phase = A_WRITTEN;
      end
    end

    // Result
    if (res_valid && res_ready) begin
      trk_t t = res.trk;
      if (job[t].phase != A_WRITTEN) fail($sformatf("result of trk %0d before its write", t));
      else begin
        if (res.op != DAT_ATOMIC_RESULT || res.dst != job[t].src || res.txn != job[t].txn ||
            res.beat != 1'b0 || res.acks != '0 || res.dirty != 1'b0 || res.addr != '0)
          fail($sformatf("result of trk %0d: header wrong", t));
        if (res.poison != job[t].poison) fail($sformatf("result of trk %0d: poison wrong", t));
        if (res.data != beat_t'(job[t].old)) fail($sformatf("result of trk %0d: data wrong", t));
        job[t].phase   = A_SENT;
        exp_evt_alu[t] = 1;
        in_store--;
      end
    end
  endtask

  task automatic one_cycle();
    @(negedge clk);
    cycle++;
    drive();
    #4;
    check_cycle();
  endtask

  task automatic run_reset(int cycles);
    rst_n = 0;
    opnd_valid = 1;
    go_valid = 1;
    rd_ready = 1;
    res_ready = 1;
    // A read taken just before the reset returns nothing
    rd_data_valid = 0;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      if (rd_valid || wr_valid || res_valid || evt_alu != '0 || evt_operand != '0 || err.valid)
        fail("output valid in reset");
    end
    @(negedge clk);
    opnd_valid = 0;
    go_valid   = 0;
    // Errors not yet reported are lost with the reset
    n_err_events -= exp_info.size();
    model_reset();
    rst_n = 1;
  endtask

  // Fill the store, then one more operand is refused and logged
  task automatic store_full_case();
    trk_t base = trk_t'(TRACKERS - AMO_CAP - 1);
    traffic_on = 0;
    repeat (40) one_cycle();
    for (int i = 0; i <= AMO_CAP; i++) begin
      @(negedge clk);
      cycle++;
      drive();
      opnd_valid = 1;
      opnd.op = DAT_OPERAND;
      opnd.trk = base + trk_t'(i);
      opnd.src = agent_t'(rng.below(AGENTS));
      opnd.poison = 0;
      if (i < AMO_CAP) begin
        job[opnd.trk].phase = A_OPERAND;
        job[opnd.trk].src = opnd.src;
        job[opnd.trk].operand = opnd.data[63:0];
        job[opnd.trk].compare = opnd.data[127:64];
        job[opnd.trk].opnd_poison = 0;
        for (int w = 0; w < 8; w++) line[opnd.trk][w] = rng.next();
        line_poison[opnd.trk] = '0;
        opnd_real = 1;
        in_store++;
        set_expect();
      end else begin
        // The last tracker waits too, as the intake's cap would not let it
        set_expect();
        opnd_expect[opnd.trk] = 1'b1;
        expect_refusal(4'd1);
      end
      #4;
      check_cycle();
    end
    repeat (3) one_cycle();
    if (exp_info.size() != 0) fail("refused operand not logged");
    traffic_on = 1;
  endtask

  initial begin
    longint unsigned seed = 1;
    int reset_at;
    bit full_done = 0;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed);
    errors = 0;
    cycle = 0;
    traffic_on = 0;
    pause_new = 0;
    stall_rd_pct = 30;
    stall_res_pct = 30;
    model_reset();
    run_reset(3);

    // Random atomics, with a full store and a reset on the way
    traffic_on = 1;
    reset_at   = int'(ATOMICS / 2 + rng.below(ATOMICS / 4));
    while (started < ATOMICS) begin
      one_cycle();
      if (started == ATOMICS / 4 && !full_done) begin
        pause_new = 1;
        if (in_store == 0) begin
          store_full_case();
          full_done = 1;
          pause_new = 0;
        end
      end
      if (started == ATOMICS / 3) stall_res_pct = 80;
      if (started == ATOMICS / 2) begin
        stall_res_pct = 0;
        stall_rd_pct  = 0;
      end
      if (started == reset_at) begin
        repeat (int'(rng.below(12))) one_cycle();
        run_reset(2 + rng.below(3));
        n_resets++;
        reset_at = -1;
        stall_res_pct = 30;
        stall_rd_pct = 30;
      end
    end

    // Drain
    stall_rd_pct  = 20;
    stall_res_pct = 20;
    repeat (HOLD_MIN + HOLD_SPAN + 400) one_cycle();
    for (int t = 0; t < TRACKERS; t++) begin
      if (job[t].phase != A_IDLE) fail($sformatf("atomic on trk %0d never finished", t));
    end
    if (exp_info.size() != 0) fail("a stray operand was not logged");
    if (n_stray_src == 0 || n_stray_other == 0 || n_dup == 0)
      fail("stray operands of every kind did not all run");
    if (n_cas_hit == 0 || n_poisoned == 0) fail("CAS hits or poisoned atomics never ran");
    if (n_held == 0) fail("no atomic was ordered long after its operand");
    if (n_err_counted != n_err_events)
      fail($sformatf("%0d protocol errors counted, %0d made", n_err_counted, n_err_events));

    $display("atomic: seed %0d, %0d started, %0d finished, %0d CAS hits, %0d poisoned, %0d resets",
             seed, started, finished, n_cas_hit, n_poisoned, n_resets);
    $display("atomic: %0d orders held back, %0d protocol errors counted", n_held, n_err_counted);
    $display("atomic: %0d operands from the wrong agent, %0d other strays, %0d duplicates",
             n_stray_src, n_stray_other, n_dup);
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
