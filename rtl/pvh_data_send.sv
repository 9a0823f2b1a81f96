// DATA out of the data buffer. A send job armed by D3 waits for its slot
// to fill and a credit of its agent. The pick registers the next job while
// the current candidate reads its two beats from the banks, and memory
// data for an armed send cuts through as its bank writes it. Atomic results
// wait in a one-entry buffer and share the credits and the output queue
// with the sends. A DATA_STASH job reads both banks in one cycle into a
// two-beat hold and is cancelled if either beat is poisoned, so a stash
// leaves whole and clean or not at all.
module pvh_data_send
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS   = FULL_AGENTS,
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

    // Slots with both beats valid and no merge in flight, and slots whose
    // line is ready for DATA_STASH
    input logic [TRACKERS-1:0] i_full,
    input logic [TRACKERS-1:0] i_stash_full,

    // Line of each slot's tracker, for DATA_STASH
    input line_addr_t [TRACKERS-1:0] i_addr,

    // Bank write stages, for cut-through
    input logic  [BEATS-1:0]                       i_x_go,
    input logic  [BEATS-1:0]                       i_x_from_memory,
    input logic  [BEATS-1:0][$clog2(TRACKERS)-1:0] i_x_slot,
    input logic  [BEATS-1:0][        TRACKERS-1:0] i_x_onehot,
    input strb_t [BEATS-1:0]                       i_x_eff,
    input logic  [BEATS-1:0]                       i_x_poison,
    input beat_t [BEATS-1:0]                       i_x_data,
    input logic  [BEATS-1:0]                       i_x_slot_poison,

    // Bank read ports
    input  logic [           BEATS-1:0] i_port_used,
    input  logic                        i_lw_take,
    output logic                        o_send_read,
    output logic                        o_send_take,
    output logic                        o_send_beat,
    output logic                        o_send_both,  // DATA_STASH reads both banks
    output logic [$clog2(TRACKERS)-1:0] o_send_slot,

    // Read data of the banks, one cycle after the read
    input logic  [BEATS-1:0][$clog2(TRACKERS)-1:0] i_rd_slot,
    input beat_t [BEATS-1:0]                       i_rd_data,
    input logic  [BEATS-1:0]                       i_rd_poison,
    input logic  [BEATS-1:0]                       i_rd_copy_bad, // the stash copy is poisoned

    // DATA_STASH cancelled on a poisoned beat
    output logic                        o_cancel_valid,
    output logic [$clog2(TRACKERS)-1:0] o_cancel_slot,

    // Atomic results
    input  logic     i_amo_res_valid,
    output logic     o_amo_res_ready,
    input  dat_msg_t i_amo_res,

    // DATA out
    output logic                  o_dat_out_valid,
    input  logic                  i_dat_out_ready,
    output dat_msg_t              o_dat_out,
    input  logic     [AGENTS-1:0] i_dat_out_crd
);

  localparam int unsigned SLOT_W = $clog2(TRACKERS);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [OUT_CRD_W-1:0] CRD_MAX = '1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [AGENTS-1:0] agents_t;
  typedef logic [OUT_CRD_W-1:0] crd_t;

  // Send job fields that travel with a read
  typedef struct packed {
    dat_op_e  op;
    agent_t   dst;
    txn_t     txn;
    ack_cnt_t acks;
  } send_t;

  function automatic agents_t agent_bit(agent_t agent);
    return agents_t'(1) << agent;
  endfunction

  slot_t act_slot;
  logic  act_stash;

  assign act_slot  = i_act.trk[SLOT_W-1:0];
  assign act_stash = (i_act.send_op == DAT_DATA_STASH);

  // ---------------------------------------------------------------------
  // Credits. Returns and takes are registered before they reach the
  // counters, so a count lags its last take by a cycle. The credit check
  // is kept as a register, set from the next count less this cycle's take,
  // so the pick and the cut-through start from a flop.
  // ---------------------------------------------------------------------
  crd_t       [AGENTS-1:0] crd_r;
  crd_t       [AGENTS-1:0] crd_nxt;
  agents_t                 crd_ret_r;
  agents_t                 crd_take_r;
  agents_t                 has_crd_r;
  agent_vec_t              has_crd_all;
  agents_t                 crd_take;

  always_comb begin
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      crd_nxt[agent] = crd_r[agent];
      if (crd_ret_r[agent] && !crd_take_r[agent]) begin
        crd_nxt[agent] = crd_r[agent] + 1'b1;
      end else if (!crd_ret_r[agent] && crd_take_r[agent]) begin
        crd_nxt[agent] = crd_r[agent] - 1'b1;
      end
    end
  end

  assign has_crd_all = agent_vec_t'(has_crd_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crd_ret_r  <= '0;
      crd_take_r <= '0;
      crd_r      <= '0;
      has_crd_r  <= '0;
    end else begin
      crd_ret_r  <= i_dat_out_crd;
      crd_take_r <= crd_take;
      crd_r      <= crd_nxt;
      for (int unsigned agent = 0; agent < AGENTS; agent++) begin
        has_crd_r[agent] <= crd_take[agent] ? (crd_nxt[agent] > crd_t'(1)) : (crd_nxt[agent] != '0);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Send jobs
  // ---------------------------------------------------------------------
  logic     [ TRACKERS-1:0] send_pend_r;
  logic     [ TRACKERS-1:0] send_next_r;  // beat to send next
  logic     [ TRACKERS-1:0] stash_job_r;  // the job is DATA_STASH
  logic     [ TRACKERS-1:0] job_full;
  send_t    [ TRACKERS-1:0] send_r;

  // Next job and the current candidate
  logic     [ TRACKERS-1:0] send_ready_r;
  logic     [ TRACKERS-1:0] send_ready;
  logic     [ TRACKERS-1:0] send_grant;
  slot_t                    send_pick;
  logic                     send_any;
  agent_t                   pick_dst;
  logic     [ TRACKERS-1:0] direct_grant;
  slot_t                    direct_pick;
  logic                     direct_any;
  agent_t                   direct_dst;
  logic     [ TRACKERS-1:0] rr_mask_r;
  logic                     pick_take;
  logic                     pick_direct;
  logic                     next_load;
  logic                     next_valid_r;
  slot_t                    next_slot_r;
  logic     [ TRACKERS-1:0] next_mask_r;  // next job's slot, one-hot
  agent_t                   next_dst_r;
  logic                     cand_load;
  logic                     cand_valid_r;
  slot_t                    cand_slot_r;
  logic     [ TRACKERS-1:0] cand_mask_r;  // candidate's slot, one-hot
  agent_t                   cand_dst_r;
  logic                     cand_ok;
  logic                     cand_beat;
  logic                     cand_leave;
  logic                     cand_stash;

  // Issue
  logic                     send_can;
  logic                     send_issue;
  logic                     stash_issue;
  logic                     stash_ret_r;
  logic                     hold_valid_r;
  logic                     hold_busy;
  logic                     hold_bad_r;
  logic                     hold_next_r;
  slot_t                    hold_slot_r;
  agent_t                   hold_dst_r;
  line_addr_t               hold_addr_r;
  beat_t    [    BEATS-1:0] hold_data_r;
  logic                     hold_go;
  logic                     send_ret_r;
  logic                     send_ret_bank_r;
  send_t                    send_ret_info_r;
  logic     [    BEATS-1:0] cut_go;
  send_t    [    BEATS-1:0] cut_info;
  slot_t                    cut_slot;
  logic                     cut_bank;
  send_t                    cut_job;
  logic                     amo_buf_valid_r;
  dat_msg_t                 amo_buf_r;
  logic                     amo_room;
  logic                     amo_go;
  logic                     amo_turn_r;

  logic                     out_push;
  logic                     out_pop;
  logic                     out_full;
  logic                     out_empty;
  logic     [OUT_CNT_W-1:0] out_count;
  dat_msg_t                 out_msg;
  dat_msg_t                 out_head;

  // A DATA_STASH job has its own slot condition, and waits while the hold
  // has a stash in it
  assign job_full = (stash_job_r & i_stash_full & {TRACKERS{!hold_busy}}) | (~stash_job_r & i_full);

  // Ready jobs are registered before the pick, so the pick does not wait
  // for the credit look-up. A job that lost its credit or its slot since
  // then is dropped as a candidate. The jobs already taken stay out, and
  // the candidate's slot also in the cycle after it leaves.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_ready_r <= '0;
    end else begin
      for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
        send_ready_r[slot] <= send_pend_r[slot] && job_full[slot] &&
            has_crd_all[send_r[slot].dst] && !cand_mask_r[slot];
      end
    end
  end

  // The next register is empty whenever a pick is made, so only the
  // candidate's slot is left out here
  assign send_ready = send_ready_r & ~cand_mask_r;

  agent_t [TRACKERS-1:0] job_dst;

  always_comb begin
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      job_dst[slot] = send_r[slot].dst;
    end
  end

  function automatic agent_t grant_dst(logic [TRACKERS-1:0] grant, agent_t [TRACKERS-1:0] dsts);
    agent_t dst;
    dst = '0;
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      dst = dst | (dsts[slot] & {AGENT_W{grant[slot]}});
    end
    return dst;
  endfunction

  // A pick into an empty candidate register has no candidate to leave out,
  // so it is made again from the registered jobs alone. This keeps the
  // candidate's mask off its own next state.
  assign send_grant = TRACKERS'(round_robin_onehot(PICK_W'(send_ready), PICK_W'(rr_mask_r)));
  assign send_pick = slot_t'(onehot_index(PICK_W'(send_grant)));
  assign send_any = (send_ready != '0);
  assign pick_dst = grant_dst(send_grant, job_dst);

  assign direct_grant = TRACKERS'(round_robin_onehot(PICK_W'(send_ready_r), PICK_W'(rr_mask_r)));
  assign direct_pick = slot_t'(onehot_index(PICK_W'(direct_grant)));
  assign direct_any = (send_ready_r != '0);
  assign direct_dst = grant_dst(direct_grant, job_dst);

  // The pick fills an empty next register, or the candidate register when
  // both are empty, so its advance waits for no issue decision
  assign pick_direct = direct_any && !next_valid_r && !cand_valid_r;
  assign next_load = send_any && !next_valid_r && cand_valid_r;
  assign pick_take = pick_direct || next_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r <= '1;
    end else if (pick_take) begin
      rr_mask_r <= TRACKERS'(prefix_or(PICK_W'(send_grant)) << 1);
    end
  end

  // The candidate stays for both beats. It is dropped when it lost its
  // credit or its slot since the pick, and picked again later.
  assign cand_ok = cand_valid_r && send_pend_r[cand_slot_r] && job_full[cand_slot_r] &&
      has_crd_all[cand_dst_r];
  assign cand_beat = send_next_r[cand_slot_r];
  assign cand_stash = ((cand_mask_r & stash_job_r) != '0);
  assign cand_leave = (send_issue && cand_beat) || stash_issue || (cand_valid_r && !cand_ok);
  assign cand_load = next_valid_r && (!cand_valid_r || cand_leave);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_mask_r  <= '0;
      cand_valid_r <= 1'b0;
      cand_mask_r  <= '0;
    end else begin
      if (next_load) begin
        next_valid_r <= 1'b1;
        next_mask_r  <= send_grant;
      end else if (cand_load) begin
        next_valid_r <= 1'b0;
        next_mask_r  <= '0;
      end
      if (pick_direct) begin
        cand_valid_r <= 1'b1;
        cand_mask_r  <= direct_grant;
      end else if (cand_load) begin
        cand_valid_r <= 1'b1;
        cand_mask_r  <= next_mask_r;
      end else if (cand_leave) begin
        cand_valid_r <= 1'b0;
        cand_mask_r  <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (next_load) begin
      next_slot_r <= send_pick;
      next_dst_r  <= pick_dst;
    end
    if (pick_direct) begin
      cand_slot_r <= direct_pick;
      cand_dst_r  <= direct_dst;
    end else if (cand_load) begin
      cand_slot_r <= next_slot_r;
      cand_dst_r  <= next_dst_r;
    end
  end

  // Memory data cuts through when its beat is the next one to send and
  // nothing else was in the beat, one beat a cycle. Whether a slot's job
  // could take a beat of each bank now is worked out for every slot from
  // registers, and the write stage's one-hot slot selects it.
  logic   [BEATS-1:0][TRACKERS-1:0] slot_cut_ok;
  logic   [BEATS-1:0]               x_cut_ok;
  agent_t [BEATS-1:0]               cut_dst;

  always_comb begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
        slot_cut_ok[bank][slot] = send_pend_r[slot] && !stash_job_r[slot] &&
            (send_next_r[slot] == 1'(bank)) && has_crd_all[send_r[slot].dst];
      end
      x_cut_ok[bank] = ((slot_cut_ok[bank] & i_x_onehot[bank]) != '0);
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      cut_info[bank] = send_r[i_x_slot[bank]];
      cut_dst[bank]  = '0;
      for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
        cut_dst[bank] = cut_dst[bank] | (send_r[slot].dst & {AGENT_W{i_x_onehot[bank][slot]}});
      end
    end
  end

  always_comb begin
    cut_go   = '0;
    cut_slot = i_x_slot[0];
    cut_bank = 1'b0;
    cut_job  = cut_info[0];
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      cut_go[bank] = i_rst_n && i_x_go[bank] && i_x_from_memory[bank] && (i_x_eff[bank] == '1) &&
          x_cut_ok[bank] && !send_ret_r && !hold_go && (out_count < OUT_CNT_W'(OUT_DEPTH)) &&
          (cut_go == '0);
      if (cut_go[bank]) begin
        cut_slot = i_x_slot[bank];
        cut_bank = 1'(bank);
        cut_job  = cut_info[bank];
      end
    end
  end

  // One credit a cycle: a held stash beat first, then a cut-through, then
  // sends and atomic results in turn
  assign send_can = i_rst_n && cand_ok && !cand_stash && !i_port_used[cand_beat] && !i_lw_take &&
      !hold_go && (cut_go == '0) && ((out_count + OUT_CNT_W'(send_ret_r)) < OUT_CNT_W'(OUT_DEPTH));
  assign amo_room = i_rst_n && amo_buf_valid_r && has_crd_all[amo_buf_r.dst] && !send_ret_r &&
      !hold_go && (cut_go == '0) && (out_count < OUT_CNT_W'(OUT_DEPTH));
  assign amo_go = amo_room && (!send_can || amo_turn_r);
  assign send_issue = send_can && !amo_go;

  // A DATA_STASH candidate takes no credit and pushes nothing when it
  // reads, so it needs only both read ports
  assign stash_issue = i_rst_n && cand_ok && cand_stash && !i_port_used[0] && !i_port_used[1] &&
      !i_lw_take;

  assign o_send_read = cand_valid_r;
  assign o_send_take = send_issue || stash_issue;
  assign o_send_beat = cand_beat;
  assign o_send_both = cand_stash;
  assign o_send_slot = cand_slot_r;

  always_comb begin
    crd_take = '0;
    if (hold_go) begin
      crd_take = agent_bit(hold_dst_r);
    end else if (send_issue) begin
      crd_take = agent_bit(cand_dst_r);
    end else if (amo_go) begin
      crd_take = agent_bit(amo_buf_r.dst);
    end
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      if (cut_go[bank]) begin
        crd_take = agent_bit(cut_dst[bank]);
      end
    end
  end

  // Atomic results are taken into a register, so the result queue's ready
  // does not wait for the credit and cut-through decisions
  assign o_amo_res_ready = i_rst_n && !amo_buf_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      amo_buf_valid_r <= 1'b0;
    end else if (i_amo_res_valid && o_amo_res_ready) begin
      amo_buf_valid_r <= 1'b1;
    end else if (amo_go) begin
      amo_buf_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_amo_res_valid && o_amo_res_ready) begin
      amo_buf_r <= i_amo_res;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_ret_r <= 1'b0;
      amo_turn_r <= 1'b0;
    end else begin
      send_ret_r <= send_issue;
      if (send_can && amo_room) begin
        amo_turn_r <= !amo_turn_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    send_ret_bank_r <= cand_beat;
    send_ret_info_r <= send_r[cand_slot_r];
  end

  // ---------------------------------------------------------------------
  // DATA_STASH hold. Both beats are judged together one cycle after the
  // read and kept until each has a credit, so a stash never leaves with a
  // poisoned beat, and the cancel comes from a register.
  // ---------------------------------------------------------------------
  assign hold_busy = stash_ret_r || hold_valid_r;
  assign hold_go = i_rst_n && hold_valid_r && !hold_bad_r && has_crd_all[hold_dst_r] &&
      !send_ret_r && (out_count < OUT_CNT_W'(OUT_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_ret_r  <= 1'b0;
      hold_valid_r <= 1'b0;
      hold_next_r  <= 1'b0;
    end else begin
      stash_ret_r <= stash_issue;
      if (stash_ret_r) begin
        hold_valid_r <= 1'b1;
        hold_next_r  <= 1'b0;
      end else if (hold_valid_r && hold_bad_r) begin
        hold_valid_r <= 1'b0;
      end else if (hold_go) begin
        hold_valid_r <= !hold_next_r;
        hold_next_r  <= 1'b1;
      end
    end
  end

  // Hold contents hold no control state
  always_ff @(posedge i_clk) begin
    if (stash_issue) begin
      hold_slot_r <= cand_slot_r;
      hold_dst_r  <= cand_dst_r;
    end
    if (stash_ret_r) begin
      hold_addr_r <= i_addr[hold_slot_r];
      hold_data_r <= i_rd_data;
      hold_bad_r  <= (i_rd_poison != '0) || (i_rd_copy_bad != '0);
    end
  end

  assign o_cancel_valid = hold_valid_r && hold_bad_r;
  assign o_cancel_slot  = hold_slot_r;

  // ---------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_pend_r <= '0;
      send_next_r <= '0;
      stash_job_r <= '0;
    end else begin
      if (stash_issue) begin
        send_pend_r[cand_slot_r] <= 1'b0;
      end
      if (send_issue) begin
        send_next_r[cand_slot_r] <= 1'b1;
        if (cand_beat) begin
          send_pend_r[cand_slot_r] <= 1'b0;
        end
      end
      if (cut_go != '0) begin
        send_next_r[cut_slot] <= 1'b1;
        if (cut_bank) begin
          send_pend_r[cut_slot] <= 1'b0;
        end
      end

      // A decision in the clearing cycle is for the new tracker
      if (i_clear_valid) begin
        send_pend_r[i_clear_slot] <= 1'b0;
      end
      if (i_act.valid && i_act.send_valid) begin
        send_pend_r[act_slot] <= 1'b1;
        send_next_r[act_slot] <= 1'b0;
        stash_job_r[act_slot] <= act_stash;
      end
    end
  end

  // Job fields hold no control state. DATA_STASH goes to the target with
  // txn and acks zero, and its line is read from the slot's address when
  // the hold is loaded.
  always_ff @(posedge i_clk) begin
    if (i_act.valid && i_act.send_valid) begin
      send_r[act_slot] <= '{
          op: i_act.send_op,
          dst: act_stash ? i_act.stash_target : i_act.src,
          txn: act_stash ? txn_t'(0) : i_act.txn,
          acks: act_stash ? ack_cnt_t'(0) : i_act.send_acks
      };
    end
  end

  // ---------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------
  always_comb begin
    out_msg = '0;
    if (send_ret_r) begin
      out_msg.op     = send_ret_info_r.op;
      out_msg.dst    = send_ret_info_r.dst;
      out_msg.txn    = send_ret_info_r.txn;
      out_msg.trk    = trk_t'(i_rd_slot[send_ret_bank_r]);
      out_msg.acks   = send_ret_info_r.acks;
      out_msg.beat   = send_ret_bank_r;
      out_msg.poison = i_rd_poison[send_ret_bank_r];
      out_msg.data   = i_rd_data[send_ret_bank_r];
    end else if (cut_go != '0) begin
      out_msg.op     = cut_job.op;
      out_msg.dst    = cut_job.dst;
      out_msg.txn    = cut_job.txn;
      out_msg.trk    = trk_t'(cut_slot);
      out_msg.acks   = cut_job.acks;
      out_msg.beat   = cut_bank;
      out_msg.poison = i_x_poison[cut_bank] || i_x_slot_poison[cut_bank];
      out_msg.data   = i_x_data[cut_bank];
    end else if (hold_go) begin
      out_msg.op   = DAT_DATA_STASH;
      out_msg.dst  = hold_dst_r;
      out_msg.trk  = trk_t'(hold_slot_r);
      out_msg.addr = hold_addr_r;
      out_msg.beat = hold_next_r;
      out_msg.data = hold_data_r[hold_next_r];
    end else begin
      out_msg = amo_buf_r;
    end
  end

  assign out_push = send_ret_r || (cut_go != '0) || amo_go || hold_go;
  assign out_pop  = o_dat_out_valid && i_dat_out_ready;

  // DATA out leaves a flop, because the read mux alone took the path to the
  // port within a few picoseconds of its budget after global routing
  pvh_fifo #(
      .WIDTH  ($bits(dat_msg_t)),
      .DEPTH  (OUT_DEPTH),
      .OUT_REG(1'b1)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (out_push),
      .i_data (out_msg),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign o_dat_out_valid = !out_empty;
  assign o_dat_out = out_head;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dat_out_valid && !i_dat_out_ready |=> o_dat_out_valid && $stable(
      o_dat_out
  ));
  a_amo_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_amo_res_valid && !o_amo_res_ready |=> i_amo_res_valid && $stable(
      i_amo_res
  ));
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> !out_full || out_pop);
  a_one_credit_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {cut_go != '0, send_issue, amo_go, hold_go}
  ));
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {send_ret_r, cut_go != '0, amo_go, hold_go}
  ));
  a_stash_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(stash_issue && send_issue));
  a_stash_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stash_issue |-> !hold_busy);
  // Both banks return the stash's slot in the cycle after its read
  a_stash_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stash_ret_r |-> (i_rd_slot[0] == hold_slot_r) && (i_rd_slot[1] == hold_slot_r));
  // The tracker keeps its slot until its stash has left or been cancelled
  a_stash_slot_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_busy |-> !(i_clear_valid && (i_clear_slot == hold_slot_r)));
  // The line is the stash's own and leaves only on DATA_STASH
  a_stash_addr_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_valid_r |-> (i_addr[hold_slot_r] == hold_addr_r));
  a_addr_stash_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dat_out_valid && (o_dat_out.op != DAT_DATA_STASH) |-> (o_dat_out.addr == '0));
  a_stash_never_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cut_go != '0) |-> !stash_job_r[cut_slot]);
  a_send_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act.valid && i_act.send_valid |->
      !send_pend_r[act_slot] || (i_clear_valid && (i_clear_slot == act_slot)));
  a_cut_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cut_go));
  a_send_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(send_grant));
  a_direct_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(direct_grant));
  a_grants_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((send_grant & ~send_ready) == '0) && ((direct_grant & ~send_ready_r) == '0));
  a_direct_pick_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_direct |-> (direct_grant == send_grant) && (next_mask_r == '0));
  a_next_not_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      next_valid_r && cand_valid_r |-> next_slot_r != cand_slot_r);
  a_masks_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cand_mask_r == (cand_valid_r ? (TRACKERS'(1) << cand_slot_r) : '0)) &&
      (next_mask_r == (next_valid_r ? (TRACKERS'(1) << next_slot_r) : '0)));
  a_cand_not_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_issue |-> (cut_go == '0));

  a_cut_dst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cut_go != '0) |-> cut_dst[cut_bank] == cut_job.dst);
  a_cut_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cut_go != '0) |-> i_x_onehot[cut_bank] == (TRACKERS'(1'b1) << cut_slot));

  for (genvar agent = 0; agent < AGENTS; agent++) begin : g_crd_check
    a_crd_nonneg :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        crd_take[agent] |-> crd_r[agent] > crd_t'(crd_take_r[agent]));
    a_crd_check :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        has_crd_r[agent] == (crd_r[agent] > crd_t'(crd_take_r[agent])));
    a_crd_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        crd_ret_r[agent] && !crd_take_r[agent] |-> crd_r[agent] != CRD_MAX);
  end
`endif

endmodule
