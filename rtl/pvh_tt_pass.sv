// Pass scheduling. Trackers that want a pass are arbitrated round robin into
// a registered pick, and the pick's pass is loaded into one registered
// candidate for D0 when the candidate frees. When no pick waits, a new
// tracker's first lookup goes straight into the candidate in its allocation
// cycle. A candidate taken while its tracker turns out to be chained is
// killed in the next cycle.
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

    // New tracker
    input logic                    i_alloc_valid,
    input trk_req_t                i_alloc,
    input trk_t                    i_head,
    input logic     [TRACKERS-1:0] i_new_mask,
    input logic                    i_new_bad,
    input logic                    i_link,

    // Candidate to D0
    output logic  o_pass_valid,
    input  logic  i_pass_ready,
    output pass_t o_pass,
    output logic  o_pass_kill,

    output logic [TRACKERS-1:0] o_grant,
    output logic                o_bypass,
    output logic [TRACKERS-1:0] o_flight_set,
    output logic [TRACKERS-1:0] o_cand_hold
);

  localparam int unsigned ID_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;

  logic cand_valid_r;
  pass_t cand_r;
  logic cand_new_r;
  logic cand_doomed_r;
  logic cand_doomed;
  logic cand_take;
  logic cand_free;
  logic kill_r;
  logic [TRACKERS-1:0] arb_req;
  logic [TRACKERS-1:0] arb_grant;
  logic [ID_W-1:0] arb_index;
  logic arb_valid;
  logic pick_valid_r;
  logic [TRACKERS-1:0] pick_r;
  logic pick_load;
  logic pick_free;
  pass_t pick_pass;

  assign cand_doomed = cand_doomed_r || (cand_new_r && i_link);
  assign cand_take   = cand_valid_r && i_pass_ready;
  assign cand_free   = !cand_valid_r || cand_take;
  assign pick_load   = cand_free && pick_valid_r;
  assign pick_free   = !pick_valid_r || pick_load;
  assign o_bypass    = cand_free && !pick_valid_r && i_alloc_valid;
  assign o_grant     = pick_load ? pick_r : '0;

  // A new tracker waits a cycle for its compare before it may ask. A picked
  // tracker keeps its request until its pass is loaded, so the pick never
  // goes stale, and the tracker loaded now is not picked again.
  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      arb_req[t] = i_ctl[t].valid && i_ctl[t].preq && !i_new_mask[t] && !o_grant[t];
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
          acked: i_ctl[t].acked,
          bad_addr: i_bad_v[t]
      };
      if (i_ctl[t].pkind == PASS_LOOKUP) begin
        one.owner = '0;
        one.reply = RSP_RETRY;
        one.reply_data = 1'b0;
        one.acked = '0;
      end
      if (pick_r[t]) begin
        pick_pass = pick_pass | one;
      end
    end
  end

  // Candidate. A bypassed lookup gets its bad address flag in the next
  // cycle, when the check of the new line is done.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_r <= '0;
      cand_new_r <= 1'b0;
      cand_doomed_r <= 1'b0;
      kill_r <= 1'b0;
    end else begin
      kill_r <= cand_take && cand_doomed;
      if (cand_free) begin
        cand_valid_r <= pick_valid_r || i_alloc_valid;
        cand_new_r <= !pick_valid_r && i_alloc_valid;
        cand_doomed_r <= 1'b0;
        if (pick_valid_r) begin
          cand_r <= pick_pass;
        end else if (i_alloc_valid) begin
          cand_r <= '{
              kind: PASS_LOOKUP,
              trk: i_head,
              op: i_alloc.op,
              src: i_alloc.src,
              txn: i_alloc.txn,
              addr: i_alloc.addr,
              amo: i_alloc.amo,
              dword: i_alloc.dword,
              owner: '0,
              reply: RSP_RETRY,
              reply_data: 1'b0,
              acked: '0,
              bad_addr: 1'b0
          };
        end
      end else begin
        cand_new_r <= 1'b0;
        cand_doomed_r <= cand_doomed;
        if (cand_new_r) begin
          cand_r.bad_addr <= i_new_bad;
        end
      end
    end
  end

  always_comb begin
    o_pass = cand_r;
    if (cand_new_r) begin
      o_pass.bad_addr = i_new_bad;
    end
  end

  assign o_pass_valid = cand_valid_r;
  assign o_pass_kill  = kill_r;

  always_comb begin
    o_flight_set = '0;
    o_cand_hold  = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (cand_r.trk == trk_t'(t)) begin
        o_flight_set[t] = cand_take && !cand_doomed;
        o_cand_hold[t]  = cand_valid_r && !cand_doomed_r;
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
  a_new_is_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_new_r |-> cand_valid_r && (cand_r.kind == PASS_LOOKUP));
`endif

endmodule
