// Candidate pick of one pvh_fwd job table. The jobs that can send are
// registered, and a round-robin pick among them loads the candidate register
// whenever the candidate leaves. The pointer follows the registered
// candidate a cycle late, so the pick never feeds the pointer directly.
module pvh_fwd_pick
  import pvh_pkg::*;
#(
    parameter int unsigned SLOTS = FULL_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SLOTS-1:0] i_pend,
    input logic [SLOTS-1:0] i_send_ok,
    input logic             i_advance,

    output logic                     o_cand_valid,
    output logic [        SLOTS-1:0] o_cand_onehot,
    output logic [$clog2(SLOTS)-1:0] o_cand_slot,
    output logic                     o_busy
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);

  logic [SLOTS-1:0] ready_now;
  logic [SLOTS-1:0] ready_r;
  logic             busy_r;
  logic [SLOTS-1:0] request;
  logic             any_request;
  logic [SLOTS-1:0] grant;
  logic [SLOTS-1:0] mask_r;
  logic             cand_r;
  logic [SLOTS-1:0] cand_onehot_r;

  // Ready set, registered and up to a cycle stale. The candidate is left
  // out here and again at the pick, where it may be new. The busy flag
  // counts the next candidate too, which blocks the bypass by itself.
  assign ready_now = i_pend & i_send_ok & ~cand_onehot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
      busy_r  <= 1'b0;
    end else begin
      ready_r <= ready_now;
      busy_r  <= (ready_now != '0);
    end
  end

  // Round robin: the lowest request above the pointer, else the lowest
  assign request = ready_r & ~cand_onehot_r;
  assign any_request = (request != '0);
  assign grant = SLOTS'(round_robin_onehot(PICK_W'(request), PICK_W'(mask_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r        <= 1'b0;
      cand_onehot_r <= '0;
    end else if (i_advance) begin
      cand_r        <= any_request;
      cand_onehot_r <= grant;
    end
  end

  // Pointer: every position above the candidate, taken from the register.
  // A pick in the cycle right after another still sees the older pointer,
  // which the exclusion of the candidate makes up for.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (cand_r) begin
      mask_r <= SLOTS'(prefix_or(PICK_W'(cand_onehot_r))) << 1;
    end
  end

  assign o_cand_valid = cand_r;
  assign o_cand_onehot = cand_onehot_r;
  assign o_cand_slot = SLOT_W'(onehot_index(PICK_W'(cand_onehot_r)));
  assign o_busy = busy_r;

`ifndef SYNTHESIS
  a_width :
  assert property (@(posedge i_clk) SLOTS <= PICK_W);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      grant
  ) && ((grant & ~request) == '0) && ((grant != '0) == any_request));
  a_cand_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      cand_onehot_r
  ) && (cand_r == (cand_onehot_r != '0)));
  a_cand_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cand_onehot_r & ~i_pend) == '0);
  a_cand_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (request & cand_onehot_r) == '0);
  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cand_r |-> busy_r == (ready_r != '0));
  a_pointer_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_r |=> mask_r == (SLOTS'(prefix_or(
      PICK_W'($past(cand_onehot_r))
  )) << 1));
`endif

endmodule
