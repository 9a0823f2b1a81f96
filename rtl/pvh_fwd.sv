// Forward and response sender. Every D3 decision that forwards or responds
// leaves a job in a table indexed by tracker. The jobs whose targets hold
// credits are registered, a round-robin arbiter picks one of them into a
// candidate register, and the candidate loads the output register with the
// targets that hold credits then, so no message waits behind another. A
// multicast goes to those targets now and to the rest later. When the table
// is idle and every target holds a credit, the decision loads the output
// register directly, so valid rises in the cycle after D3.
module pvh_fwd
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS   = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // D3 decision: forward and response jobs. Each unit reads only its own
    // fields of the broadcast decision.
    // verilator lint_off UNUSEDSIGNAL
    input act_t i_act,
    // verilator lint_on UNUSEDSIGNAL

    // RETRY and CRD_GRANT from pvh_req_in
    input  logic     i_rin_valid,
    output logic     o_rin_ready,
    input  rsp_msg_t i_rin,

    // FWD out
    output logic                  o_fwd_valid,
    input  logic                  i_fwd_ready,
    output fwd_msg_t              o_fwd,
    input  logic     [AGENTS-1:0] i_fwd_crd,

    // RSP out
    output logic                  o_rsp_valid,
    input  logic                  i_rsp_ready,
    output rsp_msg_t              o_rsp,
    input  logic     [AGENTS-1:0] i_rsp_crd,

    // Per-tracker events: every target sent
    output logic [TRACKERS-1:0] o_evt_fwd,
    output logic [TRACKERS-1:0] o_evt_rsp
);

  localparam int unsigned SLOT_W = $clog2(TRACKERS);
  localparam logic [OUT_CRD_W-1:0] CRD_MAX = '1;

  typedef logic [AGENTS-1:0] targets_t;
  typedef logic [OUT_CRD_W-1:0] crd_t;

  function automatic targets_t agent_bit(agent_t agent);
    return targets_t'(1) << agent;
  endfunction

  logic live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Outbound credits. A counter leaves out the pulse registered last cycle
  // and the credit taken last cycle, and the credit check adds both back.
  // A direct load's FWD credits are registered as its flag and its targets,
  // so the decision's late credit check drives one flop.
  // ---------------------------------------------------------------------
  crd_t       [AGENTS-1:0] fwd_crd_r;
  crd_t       [AGENTS-1:0] rsp_crd_r;
  targets_t                fwd_in_r;
  targets_t                rsp_in_r;
  targets_t                fwd_took_job_r;
  logic                    fwd_took_act_r;
  targets_t                fwd_act_targets_r;
  targets_t                fwd_took;
  targets_t                rsp_took_r;
  targets_t                fwd_has_crd;
  targets_t                rsp_has_crd;
  agent_vec_t              rsp_has_crd_all;
  targets_t                fwd_take_job;
  logic                    fwd_take_act;
  targets_t                rsp_take;

  assign fwd_took = fwd_took_job_r | (fwd_took_act_r ? fwd_act_targets_r : '0);

  always_comb begin
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      fwd_has_crd[agent] = fwd_took[agent] ?
          ((fwd_crd_r[agent] > crd_t'(1)) || ((fwd_crd_r[agent] != '0) && fwd_in_r[agent])) :
          ((fwd_crd_r[agent] != '0) || fwd_in_r[agent]);
      rsp_has_crd[agent] = rsp_took_r[agent] ?
          ((rsp_crd_r[agent] > crd_t'(1)) || ((rsp_crd_r[agent] != '0) && rsp_in_r[agent])) :
          ((rsp_crd_r[agent] != '0) || rsp_in_r[agent]);
    end
  end

  assign rsp_has_crd_all = agent_vec_t'(rsp_has_crd);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_crd_r <= '0;
      rsp_crd_r <= '0;
      fwd_in_r <= '0;
      rsp_in_r <= '0;
      fwd_took_job_r <= '0;
      fwd_took_act_r <= 1'b0;
      rsp_took_r <= '0;
    end else begin
      for (int unsigned agent = 0; agent < AGENTS; agent++) begin
        fwd_crd_r[agent] <= fwd_crd_r[agent] + crd_t'(fwd_in_r[agent]) - crd_t'(fwd_took[agent]);
        rsp_crd_r[agent] <= rsp_crd_r[agent] + crd_t'(rsp_in_r[agent]) - crd_t'(rsp_took_r[agent]);
      end
      fwd_in_r <= i_fwd_crd;
      rsp_in_r <= i_rsp_crd;
      fwd_took_job_r <= fwd_take_job;
      fwd_took_act_r <= fwd_take_act;
      rsp_took_r <= rsp_take;
    end
  end

  // Read only behind the flag
  always_ff @(posedge i_clk) begin
    fwd_act_targets_r <= targets_t'(i_act.fwd_targets);
  end

  // ---------------------------------------------------------------------
  // Decision slice
  // ---------------------------------------------------------------------
  trk_t                  act_trk;
  logic     [SLOT_W-1:0] act_slot;
  targets_t              act_targets;
  logic                  act_fwd;
  logic                  act_rsp;

  assign act_trk = i_act.trk;
  assign act_slot = act_trk[SLOT_W-1:0];
  assign act_targets = targets_t'(i_act.fwd_targets);
  assign act_fwd = i_act.valid && i_act.fwd_valid;
  assign act_rsp = i_act.valid && i_act.rsp_valid;

  // ---------------------------------------------------------------------
  // FWD job table
  // ---------------------------------------------------------------------
  logic       [TRACKERS-1:0] fwd_pend_r;
  logic       [TRACKERS-1:0] fwd_pend;
  logic                      fwd_act_drop_r;
  logic       [  SLOT_W-1:0] fwd_act_slot_r;
  targets_t   [TRACKERS-1:0] fwd_left_r;
  fwd_op_e    [TRACKERS-1:0] fwd_op_r;
  logic       [TRACKERS-1:0] fwd_to_home_r;
  agent_t     [TRACKERS-1:0] fwd_req_r;
  txn_t       [TRACKERS-1:0] fwd_txn_r;
  line_addr_t [TRACKERS-1:0] fwd_addr_r;

  logic                      fwd_busy;
  logic                      fwd_cand;
  logic       [TRACKERS-1:0] fwd_cand_onehot;
  logic       [  SLOT_W-1:0] fwd_cand_slot;
  logic                      fwd_cand_free;
  logic                      fwd_out_free;
  logic                      fwd_load_job;
  logic                      fwd_load_act;
  logic                      fwd_act_empty;
  logic                      fwd_job_done;
  logic                      fwd_cand_sends;
  logic       [TRACKERS-1:0] fwd_slot_send;
  targets_t                  fwd_cand_left;
  targets_t                  fwd_cand_send;

  // Per job: some target holds a credit
  always_comb begin
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      fwd_slot_send[slot] = ((fwd_left_r[slot] & fwd_has_crd) != '0);
    end
  end

  // The candidate is checked against the credits again when it loads
  pvh_fwd_pick #(
      .SLOTS(TRACKERS)
  ) u_fwd_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pend       (fwd_pend),
      .i_send_ok    (fwd_slot_send),
      .i_advance    (fwd_cand_free),
      .o_cand_valid (fwd_cand),
      .o_cand_onehot(fwd_cand_onehot),
      .o_cand_slot  (fwd_cand_slot),
      .o_busy       (fwd_busy)
  );

  assign fwd_out_free  = !o_fwd_valid || i_fwd_ready;
  assign fwd_cand_free = !fwd_cand || fwd_out_free;

  // One-hot select of the candidate, a reduction per target
  always_comb begin
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      logic [TRACKERS-1:0] column;
      for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
        column[slot] = fwd_left_r[slot][agent];
      end
      fwd_cand_left[agent] = |(column & fwd_cand_onehot);
    end
  end

  // A candidate whose targets lost their credits is dropped and picked again
  // later
  assign fwd_cand_send = fwd_cand_left & fwd_has_crd;
  assign fwd_cand_sends = (fwd_cand_send != '0);
  assign fwd_job_done = ((fwd_cand_left & ~fwd_has_crd) == '0);

  // The candidate goes first; the decision bypasses only an idle table, so
  // a steady stream of decisions cannot starve a split multicast.
  assign fwd_act_empty = act_fwd && (act_targets == '0);
  assign fwd_load_job = fwd_out_free && fwd_cand_sends;
  assign fwd_load_act = fwd_out_free && !fwd_cand && !fwd_busy && act_fwd && !fwd_act_empty &&
      ((act_targets & ~fwd_has_crd) == '0);
  assign fwd_take_job = fwd_load_job ? fwd_cand_send : '0;
  assign fwd_take_act = fwd_load_act;

  // Every forward decision marks its slot pending at once, and the
  // registered drop takes the mark back in the next cycle when the decision
  // loaded directly or had no targets, so the late checks drive one flop
  assign fwd_pend = fwd_pend_r & ~(fwd_act_drop_r ? (TRACKERS'(1) << fwd_act_slot_r) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_pend_r     <= '0;
      fwd_act_drop_r <= 1'b0;
      fwd_act_slot_r <= '0;
    end else begin
      fwd_pend_r <= fwd_pend & ~({TRACKERS{fwd_load_job && fwd_job_done}} & fwd_cand_onehot);
      if (act_fwd) begin
        fwd_pend_r[act_slot] <= 1'b1;
      end
      fwd_act_drop_r <= fwd_act_empty || fwd_load_act;
      fwd_act_slot_r <= act_slot;
    end
  end

  // Job fields hold no control state. Every decision writes its job and
  // the candidate writes back the targets it has not reached, so no credit
  // check selects a write enable of the table. A candidate that loads
  // leaves the targets without a credit, and one that is dropped has no
  // target with a credit, so both write back the same mask.
  always_ff @(posedge i_clk) begin
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      if (fwd_cand_onehot[slot]) begin
        fwd_left_r[slot] <= fwd_cand_left & ~(fwd_out_free ? fwd_has_crd : '0);
      end
    end
    if (act_fwd) begin
      fwd_left_r[act_slot]    <= act_targets;
      fwd_op_r[act_slot]      <= i_act.fwd_op;
      fwd_to_home_r[act_slot] <= i_act.fwd_to_home;
      fwd_req_r[act_slot]     <= i_act.src;
      fwd_txn_r[act_slot]     <= i_act.txn;
      fwd_addr_r[act_slot]    <= i_act.addr;
    end
  end

  // Candidate's fields, an AND-OR select by its one-hot register, which
  // is faster than a mux on the encoded slot
  fwd_msg_t fwd_cand_msg;

  always_comb begin
    fwd_cand_msg = '0;
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      if (fwd_cand_onehot[slot]) begin
        fwd_cand_msg.op        = fwd_op_e'(fwd_cand_msg.op | fwd_op_r[slot]);
        fwd_cand_msg.to_home   = fwd_cand_msg.to_home | fwd_to_home_r[slot];
        fwd_cand_msg.requester = fwd_cand_msg.requester | fwd_req_r[slot];
        fwd_cand_msg.txn       = fwd_cand_msg.txn | fwd_txn_r[slot];
        fwd_cand_msg.addr      = fwd_cand_msg.addr | fwd_addr_r[slot];
      end
    end
    fwd_cand_msg.targets = agent_vec_t'(fwd_cand_send);
    fwd_cand_msg.trk     = trk_t'(fwd_cand_slot);
  end

  // FWD output register
  logic     fwd_valid_r;
  logic     fwd_last_r;
  fwd_msg_t fwd_msg_r;
  logic     fwd_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= 1'b0;
      fwd_last_r  <= 1'b0;
    end else if (fwd_out_free) begin
      fwd_valid_r <= fwd_load_job || fwd_load_act;
      fwd_last_r  <= fwd_load_act || (fwd_load_job && fwd_job_done);
    end
  end

  // The decision's fields load whenever the candidate does not, and valid
  // says whether they count
  always_ff @(posedge i_clk) begin
    if (fwd_load_job) begin
      fwd_msg_r <= fwd_cand_msg;
    end else if (fwd_out_free) begin
      fwd_msg_r.op        <= i_act.fwd_op;
      fwd_msg_r.targets   <= agent_vec_t'(act_targets);
      fwd_msg_r.to_home   <= i_act.fwd_to_home;
      fwd_msg_r.requester <= i_act.src;
      fwd_msg_r.txn       <= i_act.txn;
      fwd_msg_r.trk       <= act_trk;
      fwd_msg_r.addr      <= i_act.addr;
    end
  end

  assign o_fwd_valid = fwd_valid_r;
  assign o_fwd = fwd_msg_r;
  assign fwd_done = fwd_valid_r && i_fwd_ready && fwd_last_r;

  // ---------------------------------------------------------------------
  // RSP job table
  // ---------------------------------------------------------------------
  logic     [TRACKERS-1:0] rsp_pend_r;
  rsp_op_e  [TRACKERS-1:0] rsp_op_r;
  agent_t   [TRACKERS-1:0] rsp_dst_r;
  txn_t     [TRACKERS-1:0] rsp_txn_r;
  ack_cnt_t [TRACKERS-1:0] rsp_acks_r;

  logic                    rsp_busy;
  logic                    rsp_cand;
  logic     [TRACKERS-1:0] rsp_cand_onehot;
  logic     [  SLOT_W-1:0] rsp_cand_slot;
  logic                    rsp_cand_free;
  logic                    rsp_cand_ok;
  logic                    rsp_rin_ok;
  logic                    rsp_rin_turn_r;
  logic                    rsp_cand_go;
  logic     [TRACKERS-1:0] rsp_dst_ok;
  logic                    rsp_out_free;
  logic                    rsp_load_job;
  logic                    rsp_load_rin;
  logic                    rsp_load_act;
  logic                    rsp_act_to_table;

  always_comb begin
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      rsp_dst_ok[slot] = rsp_has_crd_all[rsp_dst_r[slot]];
    end
  end

  pvh_fwd_pick #(
      .SLOTS(TRACKERS)
  ) u_rsp_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pend       (rsp_pend_r),
      .i_send_ok    (rsp_dst_ok),
      .i_advance    (rsp_cand_free),
      .o_cand_valid (rsp_cand),
      .o_cand_onehot(rsp_cand_onehot),
      .o_cand_slot  (rsp_cand_slot),
      .o_busy       (rsp_busy)
  );

  // pvh_req_in's message is not picked: it takes turns with the candidate
  // at the output. Whose turn it is does not depend on credits, so the
  // candidate moves on without waiting for the credit check. A message
  // without a credit passes its turn on.
  assign rsp_out_free = !o_rsp_valid || i_rsp_ready;
  assign rsp_cand_ok = |(rsp_cand_onehot & rsp_dst_ok);
  assign rsp_rin_ok = live_r && i_rin_valid && rsp_has_crd_all[i_rin.dst];
  assign rsp_cand_go = rsp_cand && !(rsp_rin_turn_r && live_r && i_rin_valid);
  assign rsp_load_rin = rsp_out_free && !rsp_cand_go && rsp_rin_ok;
  assign rsp_load_job = rsp_out_free && rsp_cand_go && rsp_cand_ok;
  assign rsp_load_act = rsp_out_free && !rsp_cand && !rsp_busy && !rsp_rin_ok && act_rsp &&
      rsp_has_crd_all[i_act.src];
  assign rsp_act_to_table = act_rsp && !rsp_load_act;
  assign o_rin_ready = rsp_load_rin;

  // A candidate that lost its credit is dropped and picked again later
  assign rsp_cand_free = !rsp_cand || (rsp_out_free && rsp_cand_go);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_rin_turn_r <= 1'b0;
    end else if (rsp_out_free && rsp_cand) begin
      rsp_rin_turn_r <= rsp_cand_go;
    end
  end

  // Candidate's fields, selected as on the FWD side
  rsp_msg_t rsp_cand_msg;

  always_comb begin
    rsp_cand_msg = '0;
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      if (rsp_cand_onehot[slot]) begin
        rsp_cand_msg.op   = rsp_op_e'(rsp_cand_msg.op | rsp_op_r[slot]);
        rsp_cand_msg.dst  = rsp_cand_msg.dst | rsp_dst_r[slot];
        rsp_cand_msg.txn  = rsp_cand_msg.txn | rsp_txn_r[slot];
        rsp_cand_msg.acks = rsp_cand_msg.acks | rsp_acks_r[slot];
      end
    end
    rsp_cand_msg.trk = trk_t'(rsp_cand_slot);
  end

  // Each source's target is decoded before the load is known
  targets_t rsp_rin_bit;
  targets_t rsp_job_bit;
  targets_t rsp_act_bit;

  assign rsp_rin_bit = agent_bit(i_rin.dst);
  assign rsp_job_bit = agent_bit(rsp_cand_msg.dst);
  assign rsp_act_bit = agent_bit(i_act.src);
  assign rsp_take = (rsp_load_rin ? rsp_rin_bit : '0) | (rsp_load_job ? rsp_job_bit : '0) |
      (rsp_load_act ? rsp_act_bit : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_pend_r <= '0;
    end else begin
      rsp_pend_r <= rsp_pend_r & ~({TRACKERS{rsp_load_job}} & rsp_cand_onehot);
      if (rsp_act_to_table) begin
        rsp_pend_r[act_slot] <= 1'b1;
      end
    end
  end

  // As on the FWD side, every decision writes its job
  always_ff @(posedge i_clk) begin
    if (act_rsp) begin
      rsp_op_r[act_slot]   <= i_act.rsp_op;
      rsp_dst_r[act_slot]  <= i_act.src;
      rsp_txn_r[act_slot]  <= i_act.txn;
      rsp_acks_r[act_slot] <= i_act.rsp_acks;
    end
  end

  // RSP output register
  logic     rsp_valid_r;
  logic     rsp_from_act_r;
  rsp_msg_t rsp_msg_r;
  logic     rsp_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r    <= 1'b0;
      rsp_from_act_r <= 1'b0;
    end else if (rsp_out_free) begin
      rsp_valid_r    <= rsp_load_rin || rsp_load_job || rsp_load_act;
      rsp_from_act_r <= rsp_load_job || rsp_load_act;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_load_rin) begin
      rsp_msg_r <= i_rin;
    end else if (rsp_load_job) begin
      rsp_msg_r <= rsp_cand_msg;
    end else if (rsp_out_free) begin
      rsp_msg_r      <= '0;
      rsp_msg_r.op   <= i_act.rsp_op;
      rsp_msg_r.dst  <= i_act.src;
      rsp_msg_r.txn  <= i_act.txn;
      rsp_msg_r.trk  <= act_trk;
      rsp_msg_r.acks <= i_act.rsp_acks;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_msg_r;
  assign rsp_done = rsp_valid_r && i_rsp_ready && rsp_from_act_r;

  // ---------------------------------------------------------------------
  // Events, registered. A forward without targets is complete at once.
  // ---------------------------------------------------------------------
  logic [TRACKERS-1:0] evt_fwd_r;
  logic [TRACKERS-1:0] evt_rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_fwd_r <= '0;
      evt_rsp_r <= '0;
    end else begin
      evt_fwd_r <= '0;
      evt_rsp_r <= '0;
      if (fwd_done) begin
        evt_fwd_r[fwd_msg_r.trk[SLOT_W-1:0]] <= 1'b1;
      end
      if (fwd_act_empty) begin
        evt_fwd_r[act_slot] <= 1'b1;
      end
      if (rsp_done) begin
        evt_rsp_r[rsp_msg_r.trk[SLOT_W-1:0]] <= 1'b1;
      end
    end
  end

  assign o_evt_fwd = evt_fwd_r;
  assign o_evt_rsp = evt_rsp_r;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam agent_vec_t BUILD_AGENTS = agent_mask(AGENTS);

  logic [TRACKERS-1:0] fwd_inflight;
  logic [TRACKERS-1:0] rsp_inflight;

  always_comb begin
    fwd_inflight = fwd_pend;
    rsp_inflight = rsp_pend_r;
    if (fwd_valid_r && fwd_last_r) begin
      fwd_inflight[fwd_msg_r.trk[SLOT_W-1:0]] = 1'b1;
    end
    if (rsp_valid_r && rsp_from_act_r) begin
      rsp_inflight[rsp_msg_r.trk[SLOT_W-1:0]] = 1'b1;
    end
  end

  a_fwd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fwd_valid && !i_fwd_ready |=> o_fwd_valid && $stable(
      o_fwd
  ));
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));
  a_rin_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rin_valid && !o_rin_ready |=> i_rin_valid && $stable(
      i_rin
  ));
  a_fwd_has_targets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fwd_valid |-> o_fwd.targets != '0);
  // One message takes one credit of every target it carries and of no other
  a_fwd_take_targets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwd_load_job || fwd_load_act |=> o_fwd_valid && (agent_vec_t'(fwd_took) == o_fwd.targets));
  a_fwd_targets_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_fwd |-> (i_act.fwd_targets & ~BUILD_AGENTS) == '0);
  a_fwd_out_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fwd_valid |-> (o_fwd.targets & ~BUILD_AGENTS) == '0);
  a_fwd_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_fwd |-> !fwd_inflight[act_slot]);
  a_rsp_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_rsp |-> !rsp_inflight[act_slot]);
  a_act_trk_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act.valid |-> 32'(i_act.trk) < TRACKERS);

  for (genvar agent = 0; agent < AGENTS; agent++) begin : g_crd_check
    a_fwd_crd_nonneg :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (fwd_take_job[agent] || (fwd_take_act && act_targets[agent])) |-> fwd_has_crd[agent]);
    a_rsp_crd_nonneg :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rsp_take[agent] |-> rsp_has_crd[agent]);
    a_fwd_crd_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fwd_in_r[agent] && !fwd_took[agent] |-> fwd_crd_r[agent] != CRD_MAX);
    a_rsp_crd_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rsp_in_r[agent] && !rsp_took_r[agent] |-> rsp_crd_r[agent] != CRD_MAX);
  end
  a_fwd_cand_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwd_cand |-> fwd_pend[fwd_cand_slot] && $onehot(
      fwd_cand_onehot
  ) && fwd_cand_onehot[fwd_cand_slot]);
  a_rsp_cand_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_cand |-> rsp_pend_r[rsp_cand_slot] && $onehot(
      rsp_cand_onehot
  ) && rsp_cand_onehot[rsp_cand_slot]);
`endif

endmodule
