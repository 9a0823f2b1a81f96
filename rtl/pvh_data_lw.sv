// Memory write jobs of the data buffer. D3 arms a job with the condition
// that makes the slot ready (both beats in, the I/O data complete, or the
// atomic's result written); a ready slot reads both banks in one cycle and
// the line is pushed into the memory master's write-data FIFO from an
// output register, which ends the job. A second line can be read into a
// holding register while the first waits for room, so a line can leave
// every second cycle. A poisoned atomic on a line read from memory ends its
// job without a write. The round-robin pick is made a cycle ahead from the
// next slot state, so the banks' read address comes from a register.
module pvh_data_lw
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job arming from D3, and the slot cleared this cycle
    // verilator lint_off UNUSEDSIGNAL
    input act_t                        i_act,
    // verilator lint_on UNUSEDSIGNAL
    input logic                        i_clear_valid,
    input logic [$clog2(TRACKERS)-1:0] i_clear_slot,

    // Slot conditions
    input logic       [TRACKERS-1:0] i_line_valid,    // every byte valid
    input logic       [TRACKERS-1:0] i_io_loaded,
    input logic       [TRACKERS-1:0] i_alu_written,
    input logic       [TRACKERS-1:0] i_alu_skip,
    input logic       [TRACKERS-1:0] i_inflight,
    input line_addr_t [TRACKERS-1:0] i_addr,

    // The same conditions in the next cycle
    input logic [TRACKERS-1:0] i_line_valid_nxt,
    input logic [TRACKERS-1:0] i_io_loaded_nxt,
    input logic [TRACKERS-1:0] i_alu_written_nxt,
    input logic [TRACKERS-1:0] i_inflight_nxt,

    // Bank reads, behind every other read but the sends, and their data
    // one cycle later
    input  logic                         i_port_due,
    output logic                         o_lw_take,
    output logic  [$clog2(TRACKERS)-1:0] o_lw_slot,
    input  logic  [$clog2(TRACKERS)-1:0] i_rd_slot,
    input  strb_t [           BEATS-1:0] i_rd_live,
    input  logic  [           BEATS-1:0] i_rd_poison,
    input  beat_t [           BEATS-1:0] i_rd_data,

    // Line pushes into the memory master's write-data FIFO
    output logic     o_lw_valid,
    input  logic     i_lw_ready,
    output line_wr_t o_lw,

    // Job ends
    output logic                        o_done_valid,
    output logic [$clog2(TRACKERS)-1:0] o_done_slot,
    output logic                        o_skip_valid,
    output logic [$clog2(TRACKERS)-1:0] o_skip_slot
);

  localparam int unsigned SLOT_W = $clog2(TRACKERS);

  typedef logic [SLOT_W-1:0] slot_t;

  wr_cond_e [TRACKERS-1:0] wr_cond_r;
  wr_cond_e [TRACKERS-1:0] wr_cond_nxt;
  wr_cond_e [TRACKERS-1:0] wr_cond_armed;
  wr_cond_e [TRACKERS-1:0] wr_cond_kept;
  wr_cond_e [TRACKERS-1:0] wr_cond_taken;
  logic                    act_arm;
  logic     [TRACKERS-1:0] lw_ready_nxt;
  logic     [TRACKERS-1:0] ready_kept;
  logic     [TRACKERS-1:0] ready_taken;
  logic     [TRACKERS-1:0] skip_ready;
  logic     [TRACKERS-1:0] skip_pick;
  logic                    skip_any;
  slot_t                   skip_slot;
  logic     [TRACKERS-1:0] lw_grant;
  logic                    lw_any;
  slot_t                   lw_slot;
  logic                    lw_take;
  logic                    lw_ret_r;
  logic                    lw_valid_r;
  line_wr_t                lw_r;
  logic                    hold_valid_r;
  line_wr_t                hold_r;
  line_wr_t                ret_line;
  logic                    lw_done;
  logic                    out_from_ret;
  logic                    out_from_hold;
  logic                    hold_from_ret;
  slot_t                   act_slot;

  assign act_slot = i_act.trk[SLOT_W-1:0];

  function automatic logic cond_met(wr_cond_e cond, logic line_valid, logic io_loaded,
                                    logic alu_written, logic inflight);
    logic met;
    case (cond)
      WR_NONE: met = 1'b0;
      WR_FULL: met = line_valid;
      WR_IO:   met = io_loaded;
      WR_ALU:  met = alu_written;
      default: met = 1'b0;
    endcase
    return met && !inflight;
  endfunction

  always_comb begin
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      ready_kept[slot] = cond_met(
        wr_cond_kept[slot],
        i_line_valid_nxt[slot],
        i_io_loaded_nxt[slot],
        i_alu_written_nxt[slot],
        i_inflight_nxt[slot]
      );
      ready_taken[slot] = cond_met(
        wr_cond_taken[slot],
        i_line_valid_nxt[slot],
        i_io_loaded_nxt[slot],
        i_alu_written_nxt[slot],
        i_inflight_nxt[slot]
      );
      skip_ready[slot] = (wr_cond_r[slot] == WR_ALU) && i_alu_skip[slot] && !i_inflight[slot];
    end
  end

  assign lw_ready_nxt = lw_take ? ready_taken : ready_kept;

  // A poisoned atomic leaves a line read from memory as memory holds it, so
  // its write job ends without a write
  assign skip_pick = TRACKERS'(lowest_onehot(PICK_W'(skip_ready)));
  assign skip_any = (skip_ready != '0);

  always_comb begin
    skip_slot = '0;
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      if (skip_pick[slot]) begin
        skip_slot = slot_t'(slot);
      end
    end
  end

  // Round robin over the ready slots of the next cycle, with the pointer
  // that this cycle's take leaves. The pick is made for both outcomes and
  // the take selects one.
  logic  [TRACKERS-1:0] rr_mask_r;
  logic  [TRACKERS-1:0] rr_mask_nxt;
  logic  [TRACKERS-1:0] rr_above_r;
  logic  [TRACKERS-1:0] pick_kept;
  logic  [TRACKERS-1:0] pick_taken;
  logic  [TRACKERS-1:0] pick_nxt;
  logic                 pick_valid_r;
  logic  [TRACKERS-1:0] pick_onehot_r;
  slot_t                pick_slot_r;

  // The pointer that a pick leaves is worked out from the requests rather
  // than from the pick, since the positions above the lowest request are
  // those above its one-hot pick. This keeps a second prefix off the path.
  function automatic logic [TRACKERS-1:0] above_pick(logic [TRACKERS-1:0] request,
                                                     logic [TRACKERS-1:0] above);
    logic [TRACKERS-1:0] masked;
    masked = request & above;
    return TRACKERS'(prefix_or(PICK_W'((masked != '0) ? masked : request)) << 1);
  endfunction

  assign rr_mask_nxt = lw_take ? rr_above_r : rr_mask_r;
  assign pick_kept = TRACKERS'(round_robin_onehot(PICK_W'(ready_kept), PICK_W'(rr_mask_r)));
  assign pick_taken = TRACKERS'(round_robin_onehot(PICK_W'(ready_taken), PICK_W'(rr_above_r)));
  assign pick_nxt = lw_take ? pick_taken : pick_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r     <= '1;
      rr_above_r    <= '1;
      pick_valid_r  <= 1'b0;
      pick_onehot_r <= '0;
    end else begin
      rr_mask_r     <= rr_mask_nxt;
      rr_above_r    <= lw_take ? above_pick(ready_taken, rr_above_r) :
          above_pick(ready_kept, rr_mask_r);
      pick_valid_r  <= lw_take ? (ready_taken != '0) : (ready_kept != '0);
      pick_onehot_r <= pick_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_slot_r <= lw_take ? slot_t'(onehot_index(PICK_W'(pick_taken))) :
        slot_t'(onehot_index(PICK_W'(pick_kept)));
  end

  assign lw_any = pick_valid_r;
  assign lw_grant = pick_onehot_r;
  assign lw_slot = pick_slot_r;

  // Both banks in one cycle. The take yields to a due merge and to the I/O
  // and atomic read requests rather than to their takes, because a take
  // behind those did not fit in the cycle with the pick. It needs a free
  // output or holding register when its data returns: with no take in the
  // cycle before, nothing else can fill one in between.
  assign lw_take = lw_any && !lw_ret_r && !(lw_valid_r && hold_valid_r) && !i_port_due;
  assign lw_done = lw_valid_r && i_lw_ready;

  assign o_lw_take = lw_take;
  assign o_lw_slot = lw_slot;

  // The returning line goes to the output register when it is free or
  // pushed now, and otherwise into the holding register, which is empty
  // whenever a line returns
  assign out_from_hold = hold_valid_r && lw_done;
  assign out_from_ret = lw_ret_r && (!lw_valid_r || lw_done);
  assign hold_from_ret = lw_ret_r && !out_from_ret;

  always_comb begin
    ret_line.trk    = trk_t'(i_rd_slot);
    ret_line.addr   = line_byte_addr(i_addr[i_rd_slot]);
    ret_line.strb   = {i_rd_live[1], i_rd_live[0]};
    ret_line.poison = i_rd_poison;
    ret_line.data   = {i_rd_data[1], i_rd_data[0]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lw_ret_r     <= 1'b0;
      lw_valid_r   <= 1'b0;
      hold_valid_r <= 1'b0;
    end else begin
      lw_ret_r <= lw_take;
      if (out_from_hold || out_from_ret) begin
        lw_valid_r <= 1'b1;
      end else if (lw_done) begin
        lw_valid_r <= 1'b0;
      end
      if (hold_from_ret) begin
        hold_valid_r <= 1'b1;
      end else if (out_from_hold) begin
        hold_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_from_hold) begin
      lw_r <= hold_r;
    end else if (out_from_ret) begin
      lw_r <= ret_line;
    end
    if (hold_from_ret) begin
      hold_r <= ret_line;
    end
  end

  assign o_lw_valid = lw_valid_r;
  assign o_lw = lw_r;
  assign o_done_valid = lw_done;
  assign o_done_slot = lw_r.trk[SLOT_W-1:0];
  assign o_skip_valid = skip_any;
  assign o_skip_slot = skip_slot;

  // Job state. A slot that the skip ends holds a poisoned atomic and is not
  // ready either way, so the next cycle's pick uses the jobs before the skip
  // and stays clear of the skip's own pick.
  assign act_arm = i_act.valid && (i_act.wr_cond != WR_NONE);

  // Job conditions with and without this cycle's take
  always_comb begin
    wr_cond_kept  = wr_cond_r;
    wr_cond_taken = wr_cond_r;
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      if (lw_grant[slot]) begin
        wr_cond_taken[slot] = WR_NONE;
      end
    end

    // A decision in the clearing cycle is for the new tracker
    if (i_clear_valid) begin
      wr_cond_kept[i_clear_slot]  = WR_NONE;
      wr_cond_taken[i_clear_slot] = WR_NONE;
    end
    if (act_arm) begin
      wr_cond_kept[act_slot]  = i_act.wr_cond;
      wr_cond_taken[act_slot] = i_act.wr_cond;
    end
  end

  always_comb begin
    wr_cond_armed = lw_take ? wr_cond_taken : wr_cond_kept;
    wr_cond_nxt   = wr_cond_armed;
    if (skip_any && !(act_arm && (act_slot == skip_slot))) begin
      wr_cond_nxt[skip_slot] = WR_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
        wr_cond_r[slot] <= WR_NONE;
      end
    end else begin
      wr_cond_r <= wr_cond_nxt;
    end
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  // The pick made a cycle ahead equals a round robin over this cycle's
  // ready slots
  logic [TRACKERS-1:0] lw_ready_now;
  logic [TRACKERS-1:0] rr_masked_now;
  logic [TRACKERS-1:0] pick_now;
  logic [TRACKERS-1:0] above_now;

  always_comb begin
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      lw_ready_now[slot] = cond_met(
        wr_cond_r[slot],
        i_line_valid[slot],
        i_io_loaded[slot],
        i_alu_written[slot],
        i_inflight[slot]
      );
    end
  end

  assign above_now = TRACKERS'(prefix_or(PICK_W'(pick_onehot_r)) << 1);
  assign rr_masked_now = lw_ready_now & rr_mask_r;
  assign pick_now = TRACKERS'(lowest_onehot(
      PICK_W'((rr_masked_now != '0) ? rr_masked_now : lw_ready_now)
  ));

  a_pick_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pick_valid_r == (lw_ready_now != '0)) && (pick_onehot_r == pick_now) &&
      (!pick_valid_r || (pick_onehot_r == (TRACKERS'(1'b1) << pick_slot_r))));
  a_above_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> rr_above_r == above_now);
  a_take_leaves_others :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((ready_kept ^ ready_taken) & ~lw_grant) == '0);
  a_lw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lw_valid && !i_lw_ready |=> o_lw_valid && $stable(
      o_lw
  ));
  a_hold_behind_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_valid_r |-> lw_valid_r);
  a_ret_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lw_ret_r |-> !hold_valid_r);
  a_take_every_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lw_take |=> !lw_take);
  a_skip_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skip_any |-> !lw_ready_nxt[skip_slot] && !pick_onehot_r[skip_slot]);
  a_wr_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act.valid && (i_act.wr_cond != WR_NONE) |->
      (wr_cond_r[act_slot] == WR_NONE) || (i_clear_valid && (i_clear_slot == act_slot)));
  a_no_job_out_of_reset :
  assert property (@(posedge i_clk) $rose(
      i_rst_n
  ) |-> !lw_take && !lw_ret_r && !o_lw_valid && !hold_valid_r);
  a_lw_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lw_grant));
  a_alu_outcome_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alu_written & i_alu_skip) == '0);
`endif

endmodule
