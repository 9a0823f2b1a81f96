// Unit test of pvh_fwd against a cycle-level model of the job tables, the
// round-robin candidates, the credit counters and the output registers. At
// 64 agents the forwards include the coarse mode's multicasts: every agent
// of whole groups of four, less the requester, and all 64 agents.
module tb_fwd;
  import pvh_pkg::*;

  parameter int unsigned AGENTS = FULL_AGENTS;
  parameter int unsigned TRACKERS = FULL_TRACKERS;
  parameter int unsigned CYCLES = 30000;

  localparam bit COARSE = (AGENTS > 16);

  // xorshift64, the same sequence for a seed on every simulator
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

  act_t                    act;
  logic                    rin_valid;
  logic                    rin_ready;
  rsp_msg_t                rin;
  logic                    fwd_valid;
  logic                    fwd_ready;
  fwd_msg_t                fwd;
  logic     [  AGENTS-1:0] fwd_crd;
  logic                    rsp_valid;
  logic                    rsp_ready;
  rsp_msg_t                rsp;
  logic     [  AGENTS-1:0] rsp_crd;
  logic     [TRACKERS-1:0] evt_fwd;
  logic     [TRACKERS-1:0] evt_rsp;

  pvh_fwd #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_act      (act),
      .i_rin_valid(rin_valid),
      .o_rin_ready(rin_ready),
      .i_rin      (rin),
      .o_fwd_valid(fwd_valid),
      .i_fwd_ready(fwd_ready),
      .o_fwd      (fwd),
      .i_fwd_crd  (fwd_crd),
      .o_rsp_valid(rsp_valid),
      .i_rsp_ready(rsp_ready),
      .o_rsp      (rsp),
      .i_rsp_crd  (rsp_crd),
      .o_evt_fwd  (evt_fwd),
      .o_evt_rsp  (evt_rsp)
  );

  // ---------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------
  typedef logic [AGENTS-1:0] targets_t;

  typedef struct {
    bit         active;
    fwd_op_e    op;
    logic       to_home;
    agent_t     req;
    txn_t       txn;
    line_addr_t addr;
    targets_t   left;     // not yet loaded into the output register
  } fwd_job_t;

  typedef struct {
    bit       active;
    rsp_msg_t msg;
    bit       loaded;
  } rsp_job_t;

  fwd_job_t fjob         [TRACKERS];
  rsp_job_t rjob         [TRACKERS];
  int       fwd_crd_m    [  AGENTS];  // the unit's counters as the model sees them
  int       rsp_crd_m    [  AGENTS];
  int       fwd_agent_out[  AGENTS];  // credits an agent has granted and not yet received
  int       rsp_agent_out[  AGENTS];
  int       fwd_return_at[  AGENTS]                                                       [$];
  int       rsp_return_at[  AGENTS]                                                       [$];
  int       fwd_to_grant [  AGENTS];
  int       rsp_to_grant [  AGENTS];
  bit       fwd_hold     [  AGENTS];  // agent keeps its credits back for a while
  bit       rsp_hold     [  AGENTS];
  bit       exp_evt_fwd  [TRACKERS];
  bit       exp_evt_rsp  [TRACKERS];
  rsp_msg_t rin_q        [       $];

  // Prediction made in the previous cycle: what the edge loads
  typedef enum {
    LOAD_NONE,
    LOAD_JOB,
    LOAD_ACT,
    LOAD_RIN
  } load_e;

  bit       f_pred_free;
  load_e    f_pred_load;
  trk_t     f_pred_trk;
  targets_t f_pred_crd;
  bit       r_pred_free;
  load_e    r_pred_load;
  trk_t     r_pred_trk;
  rsp_msg_t r_pred_rin_msg;

  // Candidates, picked round-robin from the jobs that were ready in the
  // previous cycle, above the candidate of the previous cycle. The request
  // side's message takes turns with the response candidate.
  bit       f_cand_valid;
  int       f_cand;
  int       f_rr_last;
  int       f_rr_next;
  bit       f_ready_last                                       [TRACKERS];
  bit       r_cand_valid;
  int       r_cand;
  int       r_rr_last;
  int       r_rr_next;
  bit       r_ready_last                                       [TRACKERS];
  bit       r_rin_turn;
  bit       rin_taken;
  bit       fwd_last_in_reg;
  bit       rsp_act_in_reg;

  int       errors;
  int       cycle;
  int       n_fwd_msgs;
  int       n_fwd_split;
  int       n_fwd_all;  // messages to every agent of the build
  int       n_fwd_bypass;
  int       n_rsp_msgs;
  int       n_rsp_bypass;
  int       n_rin;
  int       n_fwd_jobs;
  int       n_rsp_jobs;
  int       n_resets;
  bit       traffic_on;
  bit       check_latency;
  int       act_cycle;
  trk_t     act_trk_seen;
  rng_t     rng;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic model_reset();
    for (int t = 0; t < TRACKERS; t++) begin
      fjob[t].active = 0;
      rjob[t].active = 0;
      exp_evt_fwd[t] = 0;
      exp_evt_rsp[t] = 0;
    end
    for (int a = 0; a < AGENTS; a++) begin
      fwd_crd_m[a] = 0;
      rsp_crd_m[a] = 0;
      fwd_agent_out[a] = 0;
      rsp_agent_out[a] = 0;
      fwd_return_at[a].delete();
      rsp_return_at[a].delete();
      fwd_to_grant[a] = 1 + rng.below(4);
      rsp_to_grant[a] = 1 + rng.below(4);
      fwd_hold[a] = 0;
      rsp_hold[a] = 0;
    end
    rin_q.delete();
    f_pred_free = 0;
    r_pred_free = 0;
    f_cand_valid = 0;
    r_cand_valid = 0;
    f_rr_last = -1;
    r_rr_last = -1;
    r_rin_turn = 0;
    for (int t = 0; t < TRACKERS; t++) begin
      f_ready_last[t] = 0;
      r_ready_last[t] = 0;
    end
    fwd_last_in_reg = 0;
    rsp_act_in_reg  = 0;
  endtask

  task automatic check_fwd_fields(trk_t t);
    if (fwd.op != fjob[t].op || fwd.to_home != fjob[t].to_home || fwd.requester != fjob[t].req ||
        fwd.txn != fjob[t].txn || fwd.addr != fjob[t].addr)
      fail($sformatf("FWD: trk %0d fields differ from the decision", t));
  endtask

  function automatic targets_t crd_set(ref int crd[AGENTS]);
    targets_t set = '0;
    for (int a = 0; a < AGENTS; a++) set[a] = (crd[a] > 0);
    return set;
  endfunction

  // Round robin: the lowest ready position above the last pick, else the
  // lowest of all
  function automatic int rr_pick(input bit ready[TRACKERS], input int last);
    int first = -1;
    for (int i = 0; i < TRACKERS; i++) begin
      if (ready[i]) begin
        if (i > last) return i;
        if (first < 0) first = i;
      end
    end
    return first;
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus for one cycle, driven after the falling edge
  // ---------------------------------------------------------------------
  // Every agent of some groups, without the requester half of the time, or
  // every agent of the build
  function automatic targets_t group_targets(agent_t req);
    targets_t targets = '0;
    int groups = 1 + int'(rng.below(4));
    if (rng.chance(15)) return '1;
    for (int i = 0; i < groups; i++) begin
      int g = int'(rng.below(AGENTS / 4));
      for (int a = 4 * g; a < 4 * g + 4; a++) targets[a] = 1'b1;
    end
    if (rng.chance(50)) targets[req] = 1'b0;
    return targets;
  endfunction

  task automatic drive();
    act = act_t'({$bits(act_t) / 64 + 1{rng.next()}});
    act.valid = 0;
    act.fwd_valid = 0;
    act.rsp_valid = 0;
    fwd_crd = '0;
    rsp_crd = '0;
    fwd_ready = rng.chance(70);
    rsp_ready = rng.chance(70);

    // Agents grant credits
    for (int a = 0; a < AGENTS; a++) begin
      if (rng.chance(2)) fwd_hold[a] = !fwd_hold[a];
      if (rng.chance(2)) rsp_hold[a] = !rsp_hold[a];
      while (fwd_return_at[a].size() > 0 && fwd_return_at[a][0] <= cycle) begin
        void'(fwd_return_at[a].pop_front());
        fwd_to_grant[a]++;
      end
      while (rsp_return_at[a].size() > 0 && rsp_return_at[a][0] <= cycle) begin
        void'(rsp_return_at[a].pop_front());
        rsp_to_grant[a]++;
      end
      if (fwd_to_grant[a] > 0 && !fwd_hold[a] && rng.chance(60)) begin
        fwd_crd[a] = 1'b1;
        fwd_to_grant[a]--;
        fwd_agent_out[a]++;
      end
      if (rsp_to_grant[a] > 0 && !rsp_hold[a] && rng.chance(60)) begin
        rsp_crd[a] = 1'b1;
        rsp_to_grant[a]--;
        rsp_agent_out[a]++;
      end
    end

    // Decision with a forward and/or a response
    if (traffic_on && rng.chance(45)) begin
      trk_t trk = trk_t'(rng.below(TRACKERS));
      bit   want_fwd = rng.chance(60);
      bit   want_rsp = rng.chance(50);
      act.trk = trk;
      act.src = agent_t'(rng.below(AGENTS));
      if (want_fwd && !fjob[trk].active) begin
        targets_t targets = targets_t'(rng.next());
        if (rng.chance(40)) targets = targets_t'(1) << rng.below(AGENTS);
        if (COARSE && rng.chance(40)) targets = group_targets(act.src);
        if (rng.chance(3)) targets = '0;
        act.valid = 1;
        act.fwd_valid = 1;
        act.fwd_op = fwd_op_e'(rng.below(5));
        act.fwd_targets = agent_vec_t'(targets);
      end
      if (want_rsp && !rjob[trk].active) begin
        act.valid = 1;
        act.rsp_valid = 1;
        act.rsp_op = rsp_op_e'(2 + rng.below(4));
      end
    end

    // RETRY and CRD_GRANT from the request side, held until taken
    if (!rin_valid && traffic_on && rng.chance(15)) begin
      rin = rsp_msg_t'({$bits(rsp_msg_t) / 64 + 1{rng.next()}});
      rin.op = rng.chance(50) ? RSP_RETRY : RSP_CRD_GRANT;
      rin.dst = agent_t'(rng.below(AGENTS));
      rin.trk = '0;
      rin_valid = 1;
    end
  endtask

  // ---------------------------------------------------------------------
  // Checks for one cycle, sampled before the rising edge
  // ---------------------------------------------------------------------
  task automatic check_cycle();
    targets_t fcrd;
    bit       fwd_free;
    bit       rsp_free;
    bit       any_f_job;
    bit       any_r_cand;
    bit       f_ready    [TRACKERS];
    bit       r_ready    [TRACKERS];
    bit       r_cand_ok;
    bit       rin_ok;
    bit       cand_go;

    // Load predicted for the previous edge
    if (f_pred_free) begin
      if (f_pred_load == LOAD_JOB) begin
        trk_t t = f_pred_trk;
        if (!fwd_valid || fwd.trk != t)
          fail($sformatf("FWD: the candidate trk %0d was not loaded", t));
        else if (targets_t'(fwd.targets) != (fjob[t].left & f_pred_crd))
          fail($sformatf(
               "FWD: trk %0d targets %h, expected %h", t, fwd.targets, fjob[t].left & f_pred_crd));
        else begin
          if ((fjob[t].left & ~f_pred_crd) != '0) n_fwd_split++;
          fjob[t].left &= ~f_pred_crd;
          for (int a = 0; a < AGENTS; a++) if (fwd.targets[a]) fwd_crd_m[a]--;
          fwd_last_in_reg = (fjob[t].left == '0);
          check_fwd_fields(t);
        end
      end else if (f_pred_load == LOAD_ACT) begin
        if (!fwd_valid || fwd.trk != f_pred_trk || targets_t'(fwd.targets) != fjob[f_pred_trk].left)
          fail("FWD: the idle decision did not load the output register");
        else begin
          check_fwd_fields(f_pred_trk);
          n_fwd_bypass++;
          for (int a = 0; a < AGENTS; a++) if (fwd.targets[a]) fwd_crd_m[a]--;
          fjob[f_pred_trk].left = '0;
          fwd_last_in_reg = 1;
        end
      end else if (fwd_valid) begin
        fail("FWD: loaded with nothing eligible");
      end
    end

    if (r_pred_free) begin
      if (r_pred_load == LOAD_RIN) begin
        if (!rsp_valid || rsp !== r_pred_rin_msg) fail("RSP: message of pvh_req_in not loaded");
        rsp_act_in_reg = 0;
      end else if (r_pred_load == LOAD_JOB) begin
        trk_t t = r_pred_trk;
        if (!rsp_valid || rsp !== rjob[t].msg)
          fail($sformatf("RSP: the candidate trk %0d was not loaded", t));
        else begin
          rjob[t].loaded = 1;
          rsp_crd_m[rsp.dst]--;
          rsp_act_in_reg = 1;
        end
      end else if (r_pred_load == LOAD_ACT) begin
        if (!rsp_valid || rsp !== rjob[r_pred_trk].msg)
          fail("RSP: the idle decision did not load the output register");
        else begin
          n_rsp_bypass++;
          rjob[r_pred_trk].loaded = 1;
          rsp_crd_m[rsp.dst]--;
          rsp_act_in_reg = 1;
        end
      end else if (rsp_valid) begin
        fail("RSP: loaded with nothing eligible");
      end
    end

    // Zero-load latency: FWD valid in the cycle after the decision
    if (check_latency && act_cycle == cycle - 1) begin
      if (!fwd_valid || fwd.trk != act_trk_seen) fail("FWD valid not in the cycle after D3");
    end

    // Events of this cycle
    for (int t = 0; t < TRACKERS; t++) begin
      if (evt_fwd[t] != exp_evt_fwd[t])
        fail($sformatf("evt_fwd[%0d] is %0b, expected %0b", t, evt_fwd[t], exp_evt_fwd[t]));
      if (evt_rsp[t] != exp_evt_rsp[t])
        fail($sformatf("evt_rsp[%0d] is %0b, expected %0b", t, evt_rsp[t], exp_evt_rsp[t]));
      if (exp_evt_fwd[t]) fjob[t].active = 0;
      if (exp_evt_rsp[t]) rjob[t].active = 0;
      exp_evt_fwd[t] = 0;
      exp_evt_rsp[t] = 0;
    end

    // Handshakes: agents receive, and check that they had a credit out
    if (fwd_valid && fwd_ready) begin
      n_fwd_msgs++;
      if (targets_t'(fwd.targets) == '1) n_fwd_all++;
      for (int a = 0; a < AGENTS; a++) begin
        if (fwd.targets[a]) begin
          if (fwd_agent_out[a] == 0) fail($sformatf("FWD to agent %0d without credit", a));
          fwd_agent_out[a]--;
          fwd_return_at[a].push_back(cycle + 1 + rng.below(12));
        end
      end
      if ((fwd.targets >> AGENTS) != 0) fail("FWD targets outside the build");
      if (fwd_last_in_reg) exp_evt_fwd[fwd.trk] = 1;
    end
    if (rsp_valid && rsp_ready) begin
      n_rsp_msgs++;
      if (rsp_agent_out[rsp.dst] == 0) fail($sformatf("RSP to agent %0d without credit", rsp.dst));
      rsp_agent_out[rsp.dst]--;
      rsp_return_at[rsp.dst].push_back(cycle + 1 + rng.below(12));
      if (rsp_act_in_reg) exp_evt_rsp[rsp.trk] = 1;
    end
    rin_taken = rin_valid && rin_ready;
    if (rin_taken) n_rin++;

    // Decision of this cycle enters the model
    if (act.valid && act.fwd_valid) begin
      if (fjob[act.trk].active) fail("stimulus: second forward job");
      fjob[act.trk] = '{
          active: 1,
          op: act.fwd_op,
          to_home: act.fwd_to_home,
          req: act.src,
          txn: act.txn,
          addr: act.addr,
          left: targets_t'(act.fwd_targets)
      };
      n_fwd_jobs++;
      if (act.fwd_targets == '0) begin
        exp_evt_fwd[act.trk] = 1;
      end
    end
    if (act.valid && act.rsp_valid) begin
      rsp_msg_t msg = '0;
      msg.op = act.rsp_op;
      msg.dst = act.src;
      msg.txn = act.txn;
      msg.trk = act.trk;
      msg.acks = act.rsp_acks;
      rjob[act.trk] = '{active: 1, msg: msg, loaded: 0};
      n_rsp_jobs++;
    end

    // Prediction for this edge. The candidate loads with the targets that
    // hold credits now, or is dropped if none does. The decision loads
    // directly only when there is no candidate and no job was ready in the
    // previous cycle.
    fcrd = crd_set(fwd_crd_m);
    fwd_free = !fwd_valid || fwd_ready;
    f_pred_free = fwd_free;
    f_pred_crd = fcrd;
    f_pred_load = LOAD_NONE;
    if (fwd_free && f_cand_valid && ((fjob[f_cand].left & fcrd) != '0)) begin
      f_pred_load = LOAD_JOB;
      f_pred_trk  = trk_t'(f_cand);
    end
    any_f_job = 0;
    for (int t = 0; t < TRACKERS; t++) begin
      bit is_new = act.valid && act.fwd_valid && (act.trk == trk_t'(t));
      bit is_cand = f_cand_valid && (f_cand == t);
      f_ready[t] = fjob[t].active && !is_new && !is_cand && ((fjob[t].left & fcrd) != '0);
      if (f_ready_last[t]) any_f_job = 1;
    end
    if (fwd_free && !f_cand_valid && !any_f_job && act.valid && act.fwd_valid &&
        (act.fwd_targets != '0) && ((targets_t'(act.fwd_targets) & ~fcrd) == '0)) begin
      f_pred_load = LOAD_ACT;
      f_pred_trk  = act.trk;
    end
    // The pointer follows the candidate a cycle late
    f_rr_next = f_cand_valid ? f_cand : f_rr_last;
    if (!f_cand_valid || fwd_free) begin
      f_cand = rr_pick(f_ready_last, f_rr_last);
      f_cand_valid = (f_cand >= 0);
    end
    f_rr_last = f_rr_next;
    if (f_cand_valid) f_ready[f_cand] = 0;
    f_ready_last = f_ready;

    rsp_free = !rsp_valid || rsp_ready;
    r_pred_free = rsp_free;
    r_pred_rin_msg = rin;
    r_pred_load = LOAD_NONE;
    r_cand_ok = r_cand_valid && rsp_crd_m[rjob[r_cand].msg.dst] > 0;
    rin_ok = rin_valid && rsp_crd_m[rin.dst] > 0;
    cand_go = r_cand_valid && !(r_rin_turn && rin_valid);
    any_r_cand = 0;
    for (int t = 0; t < TRACKERS; t++) begin
      bit is_new = act.valid && act.rsp_valid && (act.trk == trk_t'(t));
      bit is_cand = r_cand_valid && (r_cand == t);
      r_ready[t] = rjob[t].active && !rjob[t].loaded && !is_new && !is_cand &&
          rsp_crd_m[rjob[t].msg.dst] > 0;
      if (r_ready_last[t]) any_r_cand = 1;
    end
    if (rsp_free) begin
      if (cand_go) begin
        if (r_cand_ok) begin
          r_pred_load = LOAD_JOB;
          r_pred_trk  = trk_t'(r_cand);
        end
      end else if (rin_ok) begin
        r_pred_load = LOAD_RIN;
      end else if (!r_cand_valid && !any_r_cand && !rin_ok && act.valid && act.rsp_valid &&
                   rsp_crd_m[act.src] > 0) begin
        r_pred_load = LOAD_ACT;
        r_pred_trk  = act.trk;
      end
    end
    // The turn passes at every contest. A candidate that waits for its turn
    // stays.
    if (rsp_free && r_cand_valid) r_rin_turn = cand_go;
    r_rr_next = r_cand_valid ? r_cand : r_rr_last;
    if (!r_cand_valid || (rsp_free && cand_go)) begin
      r_cand = rr_pick(r_ready_last, r_rr_last);
      r_cand_valid = (r_cand >= 0);
    end
    r_rr_last = r_rr_next;
    if (r_cand_valid) r_ready[r_cand] = 0;
    r_ready_last = r_ready;

    // The request side's message is taken exactly when it loads
    if (rin_taken != (r_pred_load == LOAD_RIN))
      fail($sformatf(
           "RSP: pvh_req_in message ready %0b, expected %0b", rin_taken, r_pred_load == LOAD_RIN));
    if (rin_taken) rsp_crd_m[rin.dst]--;

    // Credits granted in this cycle count from the edge
    for (int a = 0; a < AGENTS; a++) begin
      if (fwd_crd[a]) fwd_crd_m[a]++;
      if (rsp_crd[a]) rsp_crd_m[a]++;
      if (fwd_crd_m[a] < 0 || rsp_crd_m[a] < 0) fail("credit counter below zero");
    end
  endtask

  // ---------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------
  task automatic run_reset(int cycles);
    rst_n = 0;
    rin_valid = 1;
    rin = rsp_msg_t'(rng.next());
    rin_taken = 0;
    act = '0;
    fwd_crd = '0;
    rsp_crd = '0;
    repeat (cycles) begin
      @(negedge clk);
      #4;
      if (rin_ready) fail("rin ready in reset");
      @(posedge clk);
      #1;
      if (fwd_valid || rsp_valid || evt_fwd != '0 || evt_rsp != '0) fail("output valid in reset");
    end
    model_reset();
    rin_valid = 0;
    rst_n = 1;
  endtask

  task automatic one_cycle();
    @(negedge clk);
    cycle++;
    if (rin_taken) rin_valid = 0;
    rin_taken = 0;
    drive();
    #4;
    check_cycle();
  endtask

  initial begin
    longint unsigned seed = 1;
    int reset_at;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed);
    errors = 0;
    cycle = 0;
    rin_valid = 0;
    traffic_on = 0;
    check_latency = 0;
    act_cycle = -10;
    run_reset(3);

    // Zero load: credits in, then single decisions with an idle table
    repeat (40) one_cycle();
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      cycle++;
      rin_taken = 0;
      drive();
      fwd_ready = 1;
      rsp_ready = 1;
      act = '0;
      act.valid = 1;
      act.trk = trk_t'(i);
      act.src = agent_t'(i % AGENTS);
      act.fwd_valid = 1;
      act.fwd_op = FWD_GETX;
      act.fwd_targets = agent_vec_t'(targets_t'(1) << ((i + 1) % AGENTS));
      act.rsp_valid = 1;
      act.rsp_op = RSP_DBID;
      act_cycle = cycle;
      act_trk_seen = act.trk;
      check_latency = 1;
      #4;
      check_cycle();
      repeat (30) one_cycle();
    end
    check_latency = 0;

    // The coarse mode's multicasts from an idle table with every credit in:
    // one message to all 64 agents, and one to the agents of groups 2 and 9
    // but the requester, agent 9. Each takes every target's credit at once.
    if (COARSE) begin
      targets_t wide[2] = '{'1, targets_t'(64'h0000_00F0_0000_0D00)};
      for (int i = 0; i < 2; i++) begin
        for (int c = 0; c < 40; c++) begin
          for (int a = 0; a < AGENTS; a++) fwd_hold[a] = 0;
          one_cycle();
        end
        @(negedge clk);
        cycle++;
        rin_taken = 0;
        drive();
        fwd_ready = 1;
        rsp_ready = 1;
        act = '0;
        act.valid = 1;
        act.trk = trk_t'(8 + i);
        act.src = agent_t'(9);
        act.fwd_valid = 1;
        act.fwd_op = (i == 0) ? FWD_RECALL : FWD_INV;
        act.fwd_to_home = (i == 0);
        act.fwd_targets = agent_vec_t'(wide[i]);
        act_cycle = cycle;
        act_trk_seen = act.trk;
        check_latency = 1;
        #4;
        check_cycle();
        one_cycle();
      end
      repeat (30) one_cycle();
      check_latency = 0;
      if (n_fwd_all == 0) fail("no message to every agent at zero load");
    end

    // Random traffic with one reset in the middle
    traffic_on = 1;
    reset_at   = CYCLES / 2 + int'(rng.below(CYCLES / 4));
    for (int i = 0; i < CYCLES; i++) begin
      if (i == reset_at) begin
        run_reset(2 + rng.below(3));
        n_resets++;
      end
      one_cycle();
    end

    // Drain: no new work, agents return every credit
    traffic_on = 0;
    for (int a = 0; a < AGENTS; a++) begin
      fwd_hold[a] = 0;
      rsp_hold[a] = 0;
    end
    for (int i = 0; i < 2000; i++) begin
      for (int a = 0; a < AGENTS; a++) begin
        fwd_hold[a] = 0;
        rsp_hold[a] = 0;
      end
      one_cycle();
    end
    for (int t = 0; t < TRACKERS; t++) begin
      if (fjob[t].active) fail($sformatf("forward job of trk %0d never finished", t));
      if (rjob[t].active) fail($sformatf("response job of trk %0d never finished", t));
    end
    if (rin_valid) fail("pvh_req_in message never taken");
    if (n_fwd_split == 0) fail("no multicast was split");
    if (n_fwd_bypass == 0 || n_rsp_bypass == 0) fail("the idle bypass never ran");

    $display(
        "fwd: seed %0d, %0d forward jobs, %0d FWD messages (%0d split, %0d bypass, %0d to all)",
        seed, n_fwd_jobs, n_fwd_msgs, n_fwd_split, n_fwd_bypass, n_fwd_all);
    $display(
        "fwd: %0d response jobs, %0d RSP messages (%0d bypass, %0d from pvh_req_in), %0d resets",
        n_rsp_jobs, n_rsp_msgs, n_rsp_bypass, n_rin, n_resets);
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
