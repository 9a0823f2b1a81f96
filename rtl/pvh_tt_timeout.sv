// Tracker timeouts and the error record. A shared prescaler counts ticks of
// 256 cycles, and a tracker that has waited TIMEOUT ticks since allocation
// times out once. One group of up to eight trackers is read a cycle and
// checked in the next, so several can time out together; all are counted at
// once, and the record names the lowest of them unless a reply error takes
// the record.
module pvh_tt_timeout
  import pvh_pkg::*;
  import pvh_tt_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [15:0] i_timeout,  // ticks, 0 disables

    input trk_ctl_t   [TRACKERS-1:0] i_ctl,
    input line_addr_t [TRACKERS-1:0] i_line,
    input trk_info_t  [TRACKERS-1:0] i_info,
    input logic       [TRACKERS-1:0] i_cand_hold,

    // Allocation restarts a tracker's timeout
    input  logic   i_alloc_valid,
    input  trk_t   i_head,
    output stamp_t o_tick,

    // Reply error detected this cycle
    input logic       i_rsp_err,
    input rsp_op_e    i_rsp_op,
    input agent_t     i_rsp_src,
    input trk_t       i_rsp_trk,
    input line_addr_t i_rsp_line,

    output err_evt_t o_err,
    output err_cnt_t o_err_cnt
);

  localparam int unsigned ID_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam int unsigned TICK_W = 8;  // prescaler, 256 cycles
  localparam int unsigned GROUP = (TRACKERS < 8) ? TRACKERS : 8;
  localparam int unsigned GROUPS = TRACKERS / GROUP;
  localparam int unsigned GROUP_ID_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  typedef logic [ID_W-1:0] id_t;
  typedef logic [GROUP_ID_W-1:0] group_id_t;
  typedef logic [GROUP-1:0] gvec_t;

  // What a timed-out tracker waits for, logged beside its opcode
  typedef enum logic [3:0] {
    PH_CHAIN   = 4'd0,
    PH_PASS    = 4'd1,
    PH_FLIGHT  = 4'd2,
    PH_PARKED  = 4'd3,
    PH_REPLIES = 4'd4,
    PH_RELOOK  = 4'd5,
    PH_COMPACK = 4'd6,
    PH_DATA    = 4'd7,
    PH_OPERAND = 4'd8,
    PH_ALU     = 4'd9,
    PH_MEMWR   = 4'd10,
    PH_JOBS    = 4'd11,
    PH_IO      = 4'd12,
    PH_DONE    = 4'd13,
    PH_STASH   = 4'd14
  } phase_e;

  function automatic id_t member_id(group_id_t group, logic [31:0] member);
    return id_t'(32'(group) * GROUP + member);
  endfunction

  // ---------------------------------------------------------------------
  // Prescaler and group scan
  // ---------------------------------------------------------------------
  logic [TICK_W-1:0] presc_r;
  stamp_t tick_r;
  group_id_t group_r;
  group_id_t check_group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      presc_r <= '0;
      tick_r <= '0;
      group_r <= '0;
      check_group_r <= '0;
    end else begin
      presc_r <= presc_r + 1'b1;
      if (presc_r == '1) begin
        tick_r <= tick_r + 1'b1;
      end
      group_r <= (group_r == group_id_t'(GROUPS - 1)) ? '0 : group_r + 1'b1;
      check_group_r <= group_r;
    end
  end

  assign o_tick = tick_r;

  // ---------------------------------------------------------------------
  // Ages of the group read this cycle
  // ---------------------------------------------------------------------
  // The group's ages are registered before the compare, because the
  // 64-to-8 select, the subtract, the compare and the count missed the
  // clock in one cycle. A tracker counts only if it was valid in both
  // cycles, so one that completes or is allocated in between is skipped.
  logic [TRACKERS-1:0] late_r;
  gvec_t live;
  gvec_t live_r;
  stamp_t [GROUP-1:0] age;
  stamp_t [GROUP-1:0] age_r;

  always_comb begin
    for (int unsigned j = 0; j < GROUP; j++) begin
      id_t id;
      id = member_id(group_r, 32'(j));
      live[j] = i_ctl[id].valid;
      age[j] = tick_r - i_ctl[id].stamp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= live;
    end
  end

  always_ff @(posedge i_clk) begin
    age_r <= age;
  end

  // ---------------------------------------------------------------------
  // Expiry of the group read last cycle, each counted once per allocation
  // ---------------------------------------------------------------------
  gvec_t expired;

  always_comb begin
    for (int unsigned j = 0; j < GROUP; j++) begin
      id_t id;
      id = member_id(check_group_r, 32'(j));
      expired[j] = live_r[j] && i_ctl[id].valid && !late_r[id] && (i_timeout != '0) &&
          (age_r[j] >= i_timeout);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r <= '0;
    end else begin
      for (int unsigned j = 0; j < GROUP; j++) begin
        if (expired[j]) begin
          late_r[member_id(check_group_r, 32'(j))] <= 1'b1;
        end
      end
      if (i_alloc_valid) begin
        late_r[i_head[ID_W-1:0]] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Counts, registered with the events of their cycle
  // ---------------------------------------------------------------------
  logic [ERR_CNT_W-1:0] timeouts;
  err_cnt_t err_cnt_r;

  always_comb begin
    timeouts = '0;
    for (int unsigned j = 0; j < GROUP; j++) begin
      timeouts = timeouts + ERR_CNT_W'(expired[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_cnt_r <= '0;
    end else begin
      err_cnt_r <= '0;
      err_cnt_r[ERR_PROTOCOL] <= ERR_CNT_W'(i_rsp_err);
      err_cnt_r[ERR_TIMEOUT] <= timeouts;
    end
  end

  assign o_err_cnt = err_cnt_r;

  // ---------------------------------------------------------------------
  // Record of the lowest tracker that timed out, one cycle later
  // ---------------------------------------------------------------------
  logic rec_valid_r;
  id_t  rec_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
      rec_id_r <= '0;
    end else begin
      rec_valid_r <= (expired != '0);
      rec_id_r <= member_id(check_group_r, 32'(lowest_index(PICK_W'(expired))));
    end
  end

  // What the tracker waits for, first unmet in this order
  trk_ctl_t rec;
  phase_e   rec_phase;

  assign rec = i_ctl[rec_id_r];

  always_comb begin
    if (rec.blocked) begin
      rec_phase = PH_CHAIN;
    end else if (rec.preq || i_cand_hold[rec_id_r]) begin
      rec_phase = PH_PASS;
    end else if (rec.flight) begin
      rec_phase = PH_FLIGHT;
    end else if (rec.parked) begin
      rec_phase = PH_PARKED;
    end else if (rec.ahead_wait) begin
      rec_phase = PH_DATA;
    end else if (rec.rphase) begin
      rec_phase = PH_REPLIES;
    end else if (rec.relook) begin
      rec_phase = PH_RELOOK;
    end else if (rec.need.comp_ack && !rec.cack) begin
      rec_phase = PH_COMPACK;
    end else if (rec.need.data && !rec.full) begin
      rec_phase = PH_DATA;
    end else if (rec.need.operand && !rec.opnd) begin
      rec_phase = PH_OPERAND;
    end else if (rec.need.alu && !rec.alu) begin
      rec_phase = PH_ALU;
    end else if (rec.need.mem_wr && !rec.wr) begin
      rec_phase = PH_MEMWR;
    end else if ((rec.fwd_need && !rec.fwd_done) || (rec.rsp_need && !rec.rsp_done)) begin
      rec_phase = PH_JOBS;
    end else if (rec.need.io && !rec.io) begin
      rec_phase = PH_IO;
    end else if (rec.need.stash && !rec.stash_reply) begin
      rec_phase = PH_STASH;
    end else begin
      rec_phase = PH_DONE;
    end
  end

  // Reply error. Its details are registered before the record, a cycle
  // after its count, because the reply check left no room for the record's
  // select in the cycle of RSP in.
  logic       rsp_err_r;
  rsp_op_e    rsp_op_r;
  agent_t     rsp_src_r;
  trk_t       rsp_trk_r;
  line_addr_t rsp_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_err_r <= 1'b0;
    end else begin
      rsp_err_r <= i_rsp_err;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_op_r   <= i_rsp_op;
    rsp_src_r  <= i_rsp_src;
    rsp_trk_r  <= i_rsp_trk;
    rsp_line_r <= i_rsp_line;
  end

  // A reply error takes the record, and a tracker that completed since its
  // expiry has no record. Both are still counted.
  err_evt_t err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else if (rsp_err_r) begin
      err_r <= '{
          valid: 1'b1,
          kind: ERR_PROTOCOL,
          addr: rsp_line_r,
          info: {rsp_op_r, rsp_src_r, rsp_trk_r}
      };
    end else if (rec_valid_r && rec.valid) begin
      err_r <= '{
          valid: 1'b1,
          kind: ERR_TIMEOUT,
          addr: i_line[rec_id_r],
          info: {i_info[rec_id_r].op, rec_phase, 2'b00, trk_t'(rec_id_r)}
      };
    end else begin
      err_r <= '0;
    end
  end

  assign o_err = err_r;

  // Control fields the phase does not look at, and id bits of a small build
  logic unused_rec;
  assign unused_rec = ^{rec, i_head};

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_groups_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) GROUPS * GROUP == TRACKERS);
  a_late_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_valid_r |-> late_r[rec_id_r]);
`endif

endmodule
