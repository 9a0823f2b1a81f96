// Far atomics. Operand beats that their tracker expects wait in an 8-entry
// store until the tracker orders execution; the unit then reads the slot
// beat holding the target 64-bit word, computes in two stages (each 16-bit
// quarter of the sum with and without a carry in, and the quarter
// comparisons, then the carries and the select), writes the new word back
// into the slot and queues one ATOMIC_RESULT beat with the old value for
// pvh_data to send. A poisoned line or operand leaves the slot as it is and
// poisons the result.
module pvh_atomic
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Operand beats from DATA in. The operand message names its tracker; the
    // requester and transaction come with the execution order. The trackers
    // that wait for an operand from the beat's source come beside it.
    input logic                i_opnd_valid,
    // verilator lint_off UNUSEDSIGNAL
    input dat_msg_t            i_opnd,
    // verilator lint_on UNUSEDSIGNAL
    input logic [TRACKERS-1:0] i_opnd_expect,

    // Execution order from the tracker
    input logic    i_go_valid,
    input amo_go_t i_go,

    // Slot access in pvh_data
    output logic              o_rd_valid,
    input  logic              i_rd_ready,
    output trk_t              o_rd_trk,
    output logic              o_rd_beat,
    input  logic              i_rd_data_valid,
    input  beat_t             i_rd_data,
    input  logic              i_rd_poison,
    output logic              o_wr_valid,
    output trk_t              o_wr_trk,
    output dword_idx_t        o_wr_dword,
    output logic              o_wr_en,
    output logic       [63:0] o_wr_data,
    output logic              o_res_valid,
    input  logic              i_res_ready,
    output dat_msg_t          o_res,

    // Per-tracker events
    output logic [TRACKERS-1:0] o_evt_operand,
    output logic [TRACKERS-1:0] o_evt_alu,

    output err_evt_t o_err,

    output err_cnt_t o_err_cnt
);

  localparam int unsigned ENTRIES = AMO_CAP;
  localparam int unsigned ENT_W = $clog2(ENTRIES);
  localparam int unsigned SLOT_W = $clog2(TRACKERS);
  localparam int unsigned WORD_W = 64;
  localparam int unsigned RES_DEPTH = 4;
  localparam int unsigned RES_CNT_W = $clog2(RES_DEPTH + 1);

  // Protocol error reasons, in err_evt_t.info[15:12]
  localparam logic [3:0] WHY_STORE_FULL = 4'd1;
  localparam logic [3:0] WHY_DUP_OPERAND = 4'd2;
  localparam logic [3:0] WHY_NO_OPERAND = 4'd3;
  localparam logic [3:0] WHY_UNEXPECTED = 4'd4;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [ENT_W-1:0] ent_t;
  typedef word_t [BEAT_W/WORD_W-1:0] beat_words_t;

  typedef struct packed {
    ent_t   ent;
    trk_t   trk;
    agent_t dst;
    txn_t   txn;
    logic   poison;
    word_t  old;
  } res_t;

  // ---------------------------------------------------------------------
  // Operand store. Operands are checked against the waiting trackers and
  // registered at the port; an entry keeps its operand until the result is
  // sent, so an atomic that looks up again after a recovery finds the
  // operand it sent once.
  // ---------------------------------------------------------------------
  logic                       opnd_ok;
  logic                       opnd_valid_r;
  logic                       opnd_ok_r;
  trk_t                       opnd_trk_r;
  agent_t                     opnd_src_r;
  logic                       opnd_poison_r;
  word_t                      opnd_data_r;
  word_t                      opnd_cmp_r;
  logic       [  ENTRIES-1:0] ent_valid_r;
  logic       [  ENTRIES-1:0] ent_go_r;
  logic       [  ENTRIES-1:0] ent_issued_r;
  trk_t       [  ENTRIES-1:0] ent_trk_r;
  word_t      [  ENTRIES-1:0] ent_opnd_r;
  word_t      [  ENTRIES-1:0] ent_cmp_r;
  logic       [  ENTRIES-1:0] ent_poison_r;
  amo_op_e    [  ENTRIES-1:0] ent_amo_r;
  dword_idx_t [  ENTRIES-1:0] ent_dword_r;
  agent_t     [  ENTRIES-1:0] ent_src_r;
  txn_t       [  ENTRIES-1:0] ent_txn_r;

  logic       [  ENTRIES-1:0] opnd_match;
  logic       [  ENTRIES-1:0] go_match;
  logic       [  ENTRIES-1:0] free_ent;
  ent_t                       free_idx;
  ent_t                       go_idx;
  logic                       opnd_take;
  logic                       opnd_stray;
  logic                       opnd_full;
  logic                       opnd_dup;
  logic                       go_take;
  logic                       go_miss;
  logic                       free_valid;
  ent_t                       free_ent_idx;

  // Read issue
  logic       [  ENTRIES-1:0] issue_req;
  logic       [  ENTRIES-1:0] issue_grant;
  ent_t                       pick_idx;
  logic                       pick_valid;
  logic                       rd_issue;
  logic                       rd_accept;
  logic                       room;
  logic                       rd_valid_r;
  ent_t                       rd_ent_r;
  logic       [RES_CNT_W-1:0] pipe_cnt_r;
  logic       [RES_CNT_W-1:0] res_count;
  logic                       res_push;
  logic                       res_pop;

  assign opnd_ok = (32'(i_opnd.trk) < TRACKERS) && i_opnd_expect[i_opnd.trk[SLOT_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opnd_valid_r <= 1'b0;
    end else begin
      opnd_valid_r <= i_opnd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_opnd_valid) begin
      opnd_ok_r     <= opnd_ok;
      opnd_trk_r    <= i_opnd.trk;
      opnd_src_r    <= i_opnd.src;
      opnd_poison_r <= i_opnd.poison;
      opnd_data_r   <= i_opnd.data[WORD_W-1:0];
      opnd_cmp_r    <= i_opnd.data[2*WORD_W-1:WORD_W];
    end
  end

  always_comb begin
    for (int unsigned ent = 0; ent < ENTRIES; ent++) begin
      opnd_match[ent] = ent_valid_r[ent] && (ent_trk_r[ent] == opnd_trk_r);
      go_match[ent]   = ent_valid_r[ent] && !ent_go_r[ent] && (ent_trk_r[ent] == i_go.trk);
    end
  end

  // Lowest free entry and the matching entry
  assign free_ent = ~ent_valid_r;

  always_comb begin
    free_idx = '0;
    go_idx   = '0;
    for (int unsigned ent = ENTRIES; ent > 0; ent--) begin
      if (free_ent[ent-1]) begin
        free_idx = ent_t'(ent - 1);
      end
      if (go_match[ent-1]) begin
        go_idx = ent_t'(ent - 1);
      end
    end
  end

  // A beat that no tracker waits for is dropped whatever the store holds
  assign opnd_stray = opnd_valid_r && !opnd_ok_r;
  assign opnd_dup   = opnd_valid_r && opnd_ok_r && (opnd_match != '0);
  assign opnd_full  = opnd_valid_r && opnd_ok_r && (free_ent == '0);
  assign opnd_take  = opnd_valid_r && opnd_ok_r && !opnd_dup && !opnd_full;
  assign go_take    = i_go_valid && (go_match != '0);
  assign go_miss    = i_go_valid && (go_match == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_valid_r <= '0;
      ent_go_r <= '0;
      ent_issued_r <= '0;
    end else begin
      if (free_valid) begin
        ent_valid_r[free_ent_idx] <= 1'b0;
        ent_go_r[free_ent_idx] <= 1'b0;
        ent_issued_r[free_ent_idx] <= 1'b0;
      end
      if (opnd_take) begin
        ent_valid_r[free_idx] <= 1'b1;
      end
      if (go_take) begin
        ent_go_r[go_idx] <= 1'b1;
      end
      if (rd_issue) begin
        ent_issued_r[pick_idx] <= 1'b1;
      end
    end
  end

  // Entry fields hold no control state
  always_ff @(posedge i_clk) begin
    if (opnd_take) begin
      ent_trk_r[free_idx]    <= opnd_trk_r;
      ent_opnd_r[free_idx]   <= opnd_data_r;
      ent_cmp_r[free_idx]    <= opnd_cmp_r;
      ent_poison_r[free_idx] <= opnd_poison_r;
    end
    if (go_take) begin
      ent_amo_r[go_idx]   <= i_go.amo;
      ent_dword_r[go_idx] <= i_go.dword;
      ent_src_r[go_idx]   <= i_go.src;
      ent_txn_r[go_idx]   <= i_go.txn;
    end
  end

  // ---------------------------------------------------------------------
  // Slot read request, registered so that it holds until accepted
  // ---------------------------------------------------------------------

  assign issue_req = ent_go_r & ~ent_issued_r;
  assign rd_accept = rd_valid_r && i_rd_ready;

  // Everything read must find a place in the result queue
  assign room = (pipe_cnt_r + res_count) < RES_CNT_W'(RES_DEPTH);
  assign rd_issue = pick_valid && room && (!rd_valid_r || rd_accept);

  pvh_arb_rr #(
      .N(ENTRIES)
  ) u_issue_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (issue_req),
      .i_advance(rd_issue),
      .o_grant  (issue_grant),
      .o_index  (pick_idx),
      .o_valid  (pick_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      pipe_cnt_r <= '0;
    end else begin
      if (rd_issue) begin
        rd_valid_r <= 1'b1;
      end else if (rd_accept) begin
        rd_valid_r <= 1'b0;
      end
      pipe_cnt_r <= pipe_cnt_r + RES_CNT_W'(rd_issue) - RES_CNT_W'(res_push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      rd_ent_r <= pick_idx;
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_trk   = ent_trk_r[rd_ent_r];
  assign o_rd_beat  = ent_dword_r[rd_ent_r][2];

  // ---------------------------------------------------------------------
  // ALU pipeline
  // ---------------------------------------------------------------------
  logic              ret_valid_r;
  ent_t              ret_ent_r;
  logic        [1:0] ret_lane;
  beat_words_t       rd_words;
  word_t             lane_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= rd_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_accept) begin
      ret_ent_r <= rd_ent_r;
    end
  end

  assign ret_lane  = ent_dword_r[ret_ent_r][1:0];
  assign rd_words  = beat_words_t'(i_rd_data);
  assign lane_word = rd_words[ret_lane];

  // Stage A: operands. The slot data is taken without an enable, and its
  // poison joins the operand's in stage B, to keep the path from the bank
  // RAM short.
  logic  a_valid_r;
  ent_t  a_ent_r;
  word_t a_old_r;
  word_t a_opnd_r;
  word_t a_cmp_r;
  logic  a_rd_poison_r;
  logic  a_opnd_poison_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= ret_valid_r && i_rd_data_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    a_old_r       <= lane_word;
    a_rd_poison_r <= i_rd_poison;
    if (ret_valid_r) begin
      a_ent_r         <= ret_ent_r;
      a_opnd_r        <= ent_opnd_r[ret_ent_r];
      a_cmp_r         <= ent_cmp_r[ret_ent_r];
      a_opnd_poison_r <= ent_poison_r[ret_ent_r];
    end
  end

  // Stage B: each 16-bit quarter is added both without and with a carry in,
  // and compared. A 64-bit add, and even a 32-bit one, does not fit in a
  // cycle with the selects around it, so stage C only picks each quarter
  // by the carry out of the one below and folds the comparisons.
  localparam int unsigned QUARTER_W = 16;
  localparam int unsigned QUARTERS = WORD_W / QUARTER_W;

  logic                                b_valid_r;
  ent_t                                b_ent_r;
  amo_op_e                             b_amo_r;
  word_t                               b_old_r;
  word_t                               b_opnd_r;
  logic    [QUARTERS-1:0][QUARTER_W:0] b_sum_r;
  logic    [QUARTERS-1:0][QUARTER_W:0] b_sum_up_r;
  logic    [QUARTERS-1:0]              b_lt_r;
  logic    [QUARTERS-1:0]              b_same_r;
  logic    [QUARTERS-1:0]              b_match_r;
  logic                                b_top_slt_r;
  logic                                b_poison_r;
  logic                                b_carry;
  word_t                               b_sum;
  logic                                b_ult_low;
  logic                                b_ult;
  logic                                b_slt;
  logic                                b_eq;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  logic signed [QUARTER_W-1:0] a_old_top;
  logic signed [QUARTER_W-1:0] a_opnd_top;

  assign a_old_top  = $signed(a_old_r[WORD_W-1-:QUARTER_W]);
  assign a_opnd_top = $signed(a_opnd_r[WORD_W-1-:QUARTER_W]);

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      b_ent_r  <= a_ent_r;
      b_amo_r  <= ent_amo_r[a_ent_r];
      b_old_r  <= a_old_r;
      b_opnd_r <= a_opnd_r;
      for (int unsigned q = 0; q < QUARTERS; q++) begin
        b_sum_r[q] <= {1'b0, a_old_r[q*QUARTER_W+:QUARTER_W]} +
            {1'b0, a_opnd_r[q*QUARTER_W+:QUARTER_W]};
        b_sum_up_r[q] <= {1'b0, a_old_r[q*QUARTER_W+:QUARTER_W]} +
            {1'b0, a_opnd_r[q*QUARTER_W+:QUARTER_W]} + 1'b1;
        b_lt_r[q] <= (a_old_r[q*QUARTER_W+:QUARTER_W] < a_opnd_r[q*QUARTER_W+:QUARTER_W]);
        b_same_r[q] <= (a_old_r[q*QUARTER_W+:QUARTER_W] == a_opnd_r[q*QUARTER_W+:QUARTER_W]);
        b_match_r[q] <= (a_old_r[q*QUARTER_W+:QUARTER_W] == a_cmp_r[q*QUARTER_W+:QUARTER_W]);
      end
      b_top_slt_r <= (a_old_top < a_opnd_top);
      b_poison_r  <= a_rd_poison_r || a_opnd_poison_r;
    end
  end

  // Stage C: carries, comparisons and select
  always_comb begin
    b_carry = 1'b0;
    for (int unsigned q = 0; q < QUARTERS; q++) begin
      b_sum[q*QUARTER_W+:QUARTER_W] = b_carry ? b_sum_up_r[q][QUARTER_W-1:0] :
          b_sum_r[q][QUARTER_W-1:0];
      b_carry = b_carry ? b_sum_up_r[q][QUARTER_W] : b_sum_r[q][QUARTER_W];
    end

    b_ult_low = 1'b0;
    for (int unsigned q = 0; q < QUARTERS - 1; q++) begin
      b_ult_low = b_lt_r[q] || (b_same_r[q] && b_ult_low);
    end
    b_ult = b_lt_r[QUARTERS-1] || (b_same_r[QUARTERS-1] && b_ult_low);
    b_slt = b_top_slt_r || (b_same_r[QUARTERS-1] && b_ult_low);
  end

  assign b_eq = (b_match_r == '1);

  word_t b_new;

  always_comb begin
    case (b_amo_r)
      AMO_ADD:  b_new = b_sum;
      AMO_SWAP: b_new = b_opnd_r;
      AMO_CAS:  b_new = b_eq ? b_opnd_r : b_old_r;
      AMO_SMIN: b_new = b_slt ? b_old_r : b_opnd_r;
      AMO_SMAX: b_new = b_slt ? b_opnd_r : b_old_r;
      AMO_UMIN: b_new = b_ult ? b_old_r : b_opnd_r;
      AMO_UMAX: b_new = b_ult ? b_opnd_r : b_old_r;
      default:  b_new = b_old_r;
    endcase
  end

  logic       wr_valid_r;
  trk_t       wr_trk_r;
  dword_idx_t wr_dword_r;
  logic       wr_en_r;
  word_t      wr_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      wr_trk_r   <= ent_trk_r[b_ent_r];
      wr_dword_r <= ent_dword_r[b_ent_r];
      wr_en_r    <= !b_poison_r;
      wr_data_r  <= b_new;
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr_trk = wr_trk_r;
  assign o_wr_dword = wr_dword_r;
  assign o_wr_en = wr_en_r;
  assign o_wr_data = wr_data_r;

  // ---------------------------------------------------------------------
  // Result queue
  // ---------------------------------------------------------------------
  res_t res_in;
  res_t res_head;
  logic res_full;
  logic res_empty;

  assign res_push = b_valid_r;
  assign res_in = '{
          ent: b_ent_r,
          trk: ent_trk_r[b_ent_r],
          dst: ent_src_r[b_ent_r],
          txn: ent_txn_r[b_ent_r],
          poison: b_poison_r,
          old: b_old_r
      };

  pvh_fifo #(
      .WIDTH($bits(res_t)),
      .DEPTH(RES_DEPTH)
  ) u_res_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (res_push),
      .i_data (res_in),
      .o_full (res_full),
      .i_pop  (res_pop),
      .o_data (res_head),
      .o_empty(res_empty),
      .o_count(res_count)
  );

  assign o_res_valid = !res_empty;
  assign res_pop = o_res_valid && i_res_ready;

  always_comb begin
    o_res        = '0;
    o_res.op     = DAT_ATOMIC_RESULT;
    o_res.dst    = res_head.dst;
    o_res.txn    = res_head.txn;
    o_res.trk    = res_head.trk;
    o_res.poison = res_head.poison;
    o_res.data   = beat_t'(res_head.old);
  end

  // The entry frees when its result has been sent
  assign free_valid   = res_pop;
  assign free_ent_idx = res_head.ent;

  // ---------------------------------------------------------------------
  // Events and errors
  // ---------------------------------------------------------------------
  logic     [TRACKERS-1:0] evt_operand_r;
  logic     [TRACKERS-1:0] evt_alu_r;
  err_evt_t                err_r;
  logic                    opnd_refused;
  logic     [         3:0] opnd_why;

  assign opnd_refused = opnd_stray || opnd_dup || opnd_full;
  assign opnd_why = opnd_stray ? WHY_UNEXPECTED : opnd_dup ? WHY_DUP_OPERAND : WHY_STORE_FULL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_operand_r <= '0;
      evt_alu_r <= '0;
      err_r.valid <= 1'b0;
    end else begin
      evt_operand_r <= '0;
      evt_alu_r <= '0;
      if (opnd_take) begin
        evt_operand_r[opnd_trk_r[SLOT_W-1:0]] <= 1'b1;
      end
      if (res_pop) begin
        evt_alu_r[res_head.trk[SLOT_W-1:0]] <= 1'b1;
      end
      err_r.valid <= opnd_refused || go_miss;
    end
  end

  // A stray operand and a stray order in one cycle report the operand
  always_ff @(posedge i_clk) begin
    err_r.kind <= ERR_PROTOCOL;
    err_r.addr <= '0;
    if (opnd_refused) begin
      err_r.info <= {opnd_why, opnd_src_r, opnd_trk_r};
    end else begin
      err_r.info <= {WHY_NO_OPERAND, i_go.src, i_go.trk};
    end
  end

  assign o_evt_operand = evt_operand_r;
  assign o_evt_alu = evt_alu_r;
  assign o_err = err_r;

  // Both protocol errors of one cycle are counted, though only the
  // operand's is logged
  err_cnt_t err_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_cnt_r <= '0;
    end else begin
      err_cnt_r <= '0;
      err_cnt_r[ERR_PROTOCOL] <= ERR_CNT_W'(opnd_refused) + ERR_CNT_W'(go_miss);
    end
  end

  assign o_err_cnt = err_cnt_r;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_trk
  ) && $stable(
      o_rd_beat
  ));
  a_rd_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_data_valid == ret_valid_r);
  a_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      o_res
  ));
  a_res_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_push |-> !res_full || res_pop);
  a_go_has_operand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go_valid |-> go_take);
  a_free_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_valid |-> ent_valid_r[free_ent_idx] && ent_issued_r[free_ent_idx]);
  a_pipe_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(pipe_cnt_r) + 32'(res_count) <= RES_DEPTH);
  a_trk_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (opnd_valid_r && opnd_ok_r |-> 32'(opnd_trk_r) < TRACKERS) and
      (i_go_valid |-> 32'(i_go.trk) < TRACKERS));
  a_issue_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(issue_grant));

  // An entry and its operand leave only when the result is sent
  for (genvar ent = 0; ent < ENTRIES; ent++) begin : g_ent_check
    a_entry_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ent_valid_r[ent] && !(free_valid && (free_ent_idx == ent_t'(ent))) |=>
        ent_valid_r[ent] && $stable(
        ent_opnd_r[ent]
    ) && $stable(
        ent_cmp_r[ent]
    ));
  end
`endif

endmodule
