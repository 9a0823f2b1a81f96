// Pass scheduling. Trackers that want a pass are arbitrated round robin into
// a registered pick, and the pick's pass is loaded into one registered
// candidate for D0 when the candidate frees. When no pick waits, a new
// tracker's first lookup is offered to D0 straight from the allocation
// register while the candidate is empty, and otherwise goes into the
// candidate. The compare and the address check of that lookup come in the
// same cycle, so a chained tracker's pass is killed and a bad address is
// flagged in the cycle after its take.
module pvh_tt_pass
  import pvh_pkg::*;
  import pvh_tt_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    input trk_ctl_t   [TRACKERS-1:0] i_ctl,
    input line_addr_t [TRACKERS-1:0] i_line,
    input trk_info_t  [TRACKERS-1:0] i_info,
    input logic       [TRACKERS-1:0] i_bad_v,

    // Allocation register and its compare
    input logic     i_alloc_valid,
    input trk_req_t i_alloc,
    input trk_t     i_alloc_tracker,
    input logic     i_new_bad,
    input logic     i_link,

    // Candidate to D0. The kill and the bad address flag apply to the pass
    // taken one cycle earlier.
    output logic  o_pass_valid,
    input  logic  i_pass_ready,
    output pass_t o_pass,
    output logic  o_pass_kill,
    output logic  o_pass_bad,

    output logic [TRACKERS-1:0] o_grant,
    output logic                o_bypass,
    output logic [TRACKERS-1:0] o_flight_set,
    output logic [TRACKERS-1:0] o_cand_hold
);

  localparam int unsigned ID_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;

  logic cand_valid_r;
  pass_t cand_r;
  logic cand_doomed_r;
  logic cand_bad_r;
  logic direct;
  logic take;
  logic take_doomed;
  logic take_bad;
  logic cand_free;
  logic new_load;
  logic kill_r;
  logic bad_r;
  pass_t new_pass;
  logic [TRACKERS-1:0] arb_req;
  logic [TRACKERS-1:0] arb_grant;
  logic [ID_W-1:0] arb_index;
  logic arb_valid;
  logic pick_valid_r;
  logic [TRACKERS-1:0] pick_r;
  logic pick_load;
  logic pick_free;
  pass_t pick_pass;

  // The offer to D0 is the candidate, or else the new lookup
  assign direct      = !cand_valid_r && !pick_valid_r && i_alloc_valid;
  assign take        = (cand_valid_r || direct) && i_pass_ready;
  assign take_doomed = cand_valid_r ? cand_doomed_r : i_link;
  assign take_bad    = cand_valid_r ? cand_bad_r : i_new_bad;
  assign cand_free   = !cand_valid_r || take;
  assign pick_load   = cand_free && pick_valid_r;
  assign pick_free   = !pick_valid_r || pick_load;
  assign new_load    = cand_free && !pick_valid_r && i_alloc_valid && !(direct && take);
  assign o_bypass    = cand_free && !pick_valid_r && i_alloc_valid;
  assign o_grant     = pick_load ? pick_r : '0;

  // A picked tracker keeps its request until its pass is loaded, so the
  // pick never goes stale, and the tracker loaded now is not picked again
  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      arb_req[t] = i_ctl[t].valid && i_ctl[t].preq && !o_grant[t];
    end
  end

  pvh_arb_rr #(
      .N(TRACKERS)
  ) u_pass_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (arb_req),
      .i_advance(pick_free),
      .o_grant  (arb_grant),
      .o_index  (arb_index),
      .o_valid  (arb_valid)
  );

  // The pick is registered to keep the arbiter apart from the wide mux
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_r <= '0;
    end else if (pick_free) begin
      pick_valid_r <= arb_valid;
      pick_r <= arb_grant;
    end
  end

  // Picked tracker's pass. A lookup carries no reply.
  always_comb begin
    pick_pass = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      pass_t one;
      one = '{
          kind: i_ctl[t].pkind,
          trk: trk_t'(t),
          op: i_info[t].op,
          src: i_info[t].src,
          txn: i_info[t].txn,
          addr: i_line[t],
          amo: i_info[t].amo,
          dword: i_info[t].dword,
          owner: i_ctl[t].owner,
          reply: i_ctl[t].reply,
          reply_data: i_ctl[t].rdata,
          bad_addr: i_bad_v[t],
          hint: i_info[t].hint,
          ahead: i_ctl[t].ahead
      };
      if (i_ctl[t].pkind == PASS_LOOKUP) begin
        one.owner = '0;
        one.reply = RSP_RETRY;
        one.reply_data = 1'b0;
      end
      if (pick_r[t]) begin
        pick_pass = pick_pass | one;
      end
    end
  end

  // New tracker's lookup. Its bad address flag is left out of the pass and
  // follows the take by a cycle, which keeps the address check off the
  // path into D1.
  assign new_pass = '{
          kind: PASS_LOOKUP,
          trk: i_alloc_tracker,
          op: i_alloc.op,
          src: i_alloc.src,
          txn: i_alloc.txn,
          addr: i_alloc.addr,
          amo: i_alloc.amo,
          dword: i_alloc.dword,
          owner: '0,
          reply: RSP_RETRY,
          reply_data: 1'b0,
          bad_addr: 1'b0,
          hint: i_alloc.hint,
          ahead: 1'b0
      };

  // Candidate. A new lookup that was not taken keeps its compare result
  // and its bad address flag beside it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_r <= '0;
      cand_doomed_r <= 1'b0;
      cand_bad_r <= 1'b0;
      kill_r <= 1'b0;
      bad_r <= 1'b0;
    end else begin
      kill_r <= take && take_doomed;
      bad_r  <= take && take_bad;
      if (cand_free) begin
        cand_valid_r <= pick_valid_r || new_load;
        cand_doomed_r <= !pick_valid_r && i_link;
        cand_bad_r <= !pick_valid_r && i_new_bad;
        if (pick_valid_r) begin
          cand_r <= pick_pass;
        end else if (new_load) begin
          cand_r <= new_pass;
        end
      end
    end
  end

  assign o_pass = cand_valid_r ? cand_r : new_pass;
  assign o_pass_valid = cand_valid_r || direct;
  assign o_pass_kill = kill_r;
  assign o_pass_bad = bad_r;

  always_comb begin
    o_flight_set = '0;
    o_cand_hold  = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (o_pass.trk == trk_t'(t)) begin
        o_flight_set[t] = take && !take_doomed;
      end
      if (cand_r.trk == trk_t'(t)) begin
        o_cand_hold[t] = cand_valid_r && !cand_doomed_r;
      end
    end
  end

  logic unused_arb;
  assign unused_arb = ^{arb_index, i_alloc.qos, i_alloc.pool};

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [TRACKERS-1:0] arb_live;

  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      arb_live[t] = i_ctl[t].valid && i_ctl[t].preq && !i_ctl[t].blocked;
    end
  end

  a_pass_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid && !i_pass_ready |=> o_pass_valid && $stable(
      o_pass
  ));
  a_kill_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass_kill |-> $past(
      o_pass_valid && i_pass_ready
  ));
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid_r |-> $onehot(pick_r));
  a_pick_wants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_r & ~arb_live) == '0);
  a_doomed_is_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_valid_r && (cand_doomed_r || cand_bad_r) |-> (cand_r.kind == PASS_LOOKUP));
  a_bad_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass_bad |-> $past(
      o_pass_valid && i_pass_ready
  ));
`endif

endmodule
