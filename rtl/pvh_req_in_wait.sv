// Retry counts, wait queues, the grant choice and the grants each source
// holds. Each class and atomics have a queue of sources in the order they
// were first retried; a (source, class) sits in its queue once while it has
// retries and goes to the back after a grant if it still has some. The grant
// goes to the oldest head past the age limit, else to the highest class
// whose pool has room, atomics last.
module pvh_req_in_wait
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS   = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SRC_W    = 4,
    parameter int unsigned WQ_N     = 4
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [15:0] i_age_limit,

    // Room of each queue's pool
    input logic [WQ_N-1:0] i_room,

    // RETRY sent this cycle as a one-hot vector, and the source's number.
    // Each head's atomic flag and class tell the queue of its retry.
    input logic [AGENTS-1:0]      i_retry_hit,
    input logic [ SRC_W-1:0]      i_retry_src,
    input logic [AGENTS-1:0]      i_head_amo,
    input logic [AGENTS-1:0][1:0] i_head_cls,

    // Grant choice, and the grant taken
    output logic [ WQ_N-1:0] o_gsel,
    output logic             o_grant_cand,
    output logic [SRC_W-1:0] o_grant_src,
    output logic [      1:0] o_grant_cls,
    input  logic             i_grant_now,

    // Granted resend allocated this cycle as a one-hot vector, with its
    // kind, and the kinds of grant each source holds (classes, then atomics)
    input  logic [AGENTS-1:0]           i_use_hit,
    input  logic                        i_use_amo,
    input  logic [       1:0]           i_use_cls,
    output logic [AGENTS-1:0][WQ_N-1:0] o_grant_open
);

  localparam int unsigned RETRY_W = TXN_W + 1;
  localparam int unsigned AGE_W = 16;
  localparam int unsigned WQ_AMO = WQ_N - 1;
  localparam int unsigned WCNT_W = $clog2(AGENTS + 1);

  typedef logic [SRC_W-1:0] src_t;
  typedef logic [AGE_W-1:0] age_t;

  typedef struct packed {
    src_t src;
    age_t stamp;
  } waiter_t;

  // Count up or down by one. Both neighbours are formed from the register
  // alone, so the late decision only selects.
  function automatic logic [RETRY_W-1:0] step(logic [RETRY_W-1:0] count, logic up, logic down);
    logic [RETRY_W-1:0] count_up;
    logic [RETRY_W-1:0] count_down;
    count_up   = count + 1'b1;
    count_down = count - 1'b1;
    if (up && !down) begin
      return count_up;
    end else if (down && !up) begin
      return count_down;
    end
    return count;
  endfunction

  function automatic logic [WCNT_W-1:0] step_cnt(logic [WCNT_W-1:0] count, logic up, logic down);
    logic [WCNT_W-1:0] count_up;
    logic [WCNT_W-1:0] count_down;
    count_up   = count + 1'b1;
    count_down = count - 1'b1;
    if (up && !down) begin
      return count_up;
    end else if (down && !up) begin
      return count_down;
    end
    return count;
  endfunction

  function automatic src_t next_wptr(src_t ptr);
    return (ptr == src_t'(AGENTS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  logic [RETRY_W-1:0] retry_r[AGENTS][QOS_CLASSES];
  logic [RETRY_W-1:0] amo_retry_r[AGENTS];
  // Each queue is read at its head and further back in every cycle, so it
  // is kept in registers, packed for the same reason as the request queues.
  waiter_t [WQ_N-1:0][AGENTS-1:0] wq_mem_r;
  src_t wq_rd_r[WQ_N];
  // Two entries behind the head, for the second entry's age after a pop
  src_t wq_rd2_r[WQ_N];
  src_t wq_wr_r[WQ_N];
  logic [WCNT_W-1:0] wq_cnt_r[WQ_N];
  age_t wq_age_r[WQ_N];
  age_t now_r;

  logic [WQ_N-1:0] wq_nz;
  logic [WQ_N-1:0] wq_nz_r;
  logic [WQ_N-1:0] wq_old;
  src_t wq_head[WQ_N];
  logic [WQ_N-1:0] wq_push;
  logic [WQ_N-1:0] wq_pop;
  src_t wq_push_src;
  logic [WQ_N-1:0] aged_r;
  logic [WQ_N-1:0] beats_r[WQ_N];

  // Each head also as a one-hot vector, which the granted count reads
  // without waiting for the grant choice
  logic [WQ_N-1:0][AGENTS-1:0] wq_head_hit;

  always_comb begin
    for (int unsigned q = 0; q < WQ_N; q++) begin
      wq_nz[q]   = wq_nz_r[q];
      wq_old[q]  = wq_nz[q] && aged_r[q];
      wq_head[q] = wq_mem_r[q][wq_rd_r[q]].src;
      for (int unsigned s = 0; s < AGENTS; s++) begin
        wq_head_hit[q][s] = (wq_head[q] == src_t'(s));
      end
    end
  end

  // ---------------------------------------------------------------------
  // Aging flags and age order, registered from the next head ages
  // ---------------------------------------------------------------------
  // The grant choice reads only these registers. Each head has two next
  // ages, one if its queue is popped and one if not, and at most one queue
  // is popped a cycle, so every pair is compared three ways ahead of the
  // pop. A queue that will be empty gets age 1, which is the age of an
  // entry pushed into it. Its flags are unused while it stays empty. A new
  // age limit takes effect a cycle after it is written.
  age_t age_pop[WQ_N];
  age_t age_stay[WQ_N];
  logic [WQ_N-1:0] aged_pop;
  logic [WQ_N-1:0] aged_stay;
  logic [WQ_N-1:0] aged_nxt;
  logic [WQ_N-1:0] beats_nxt[WQ_N];
  age_t second_age_nxt[WQ_N];
  age_t second_age_r[WQ_N];
  logic [1:0] rank[WQ_N];

  // Class order on equal ages
  assign rank[0] = 2'd1;
  assign rank[1] = 2'd2;
  assign rank[2] = 2'd3;
  assign rank[WQ_AMO] = 2'd0;

  // First queue older than the second, or as old and ranked higher
  function automatic logic beats(age_t first_age, age_t second_age, logic first_higher);
    return first_higher ? (first_age >= second_age) : (first_age > second_age);
  endfunction

  always_comb begin
    for (int unsigned q = 0; q < WQ_N; q++) begin
      if (wq_cnt_r[q] > WCNT_W'(1'b1)) begin
        age_pop[q] = second_age_r[q];
      end else begin
        age_pop[q] = AGE_W'(1'b1);
      end
      if (!wq_nz[q]) begin
        age_stay[q] = AGE_W'(1'b1);
      end else if (wq_age_r[q] != '1) begin
        age_stay[q] = wq_age_r[q] + 1'b1;
      end else begin
        age_stay[q] = wq_age_r[q];
      end
      aged_pop[q]  = (age_pop[q] >= i_age_limit);
      aged_stay[q] = (age_stay[q] >= i_age_limit);
      aged_nxt[q]  = wq_pop[q] ? aged_pop[q] : aged_stay[q];
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < WQ_N; q++) begin
      beats_nxt[q] = '0;
    end
    for (int unsigned r = 0; r < WQ_N; r++) begin
      for (int unsigned q = r + 1; q < WQ_N; q++) begin
        if (wq_pop[r]) begin
          beats_nxt[r][q] = beats(age_pop[r], age_stay[q], rank[r] > rank[q]);
        end else if (wq_pop[q]) begin
          beats_nxt[r][q] = beats(age_stay[r], age_pop[q], rank[r] > rank[q]);
        end else begin
          beats_nxt[r][q] = beats(age_stay[r], age_stay[q], rank[r] > rank[q]);
        end
        beats_nxt[q][r] = !beats_nxt[r][q];
      end
    end
  end

  // Age the second entry will have in the next cycle, kept in a register
  // so that no stamp select or subtraction comes before the compares. A
  // queue without a second entry holds 2, which is the value of an entry
  // pushed behind the head.
  always_comb begin
    for (int unsigned q = 0; q < WQ_N; q++) begin
      if (wq_pop[q]) begin
        if (wq_cnt_r[q] > WCNT_W'(2'd2)) begin
          second_age_nxt[q] = now_r + AGE_W'(2'd2) - wq_mem_r[q][wq_rd2_r[q]].stamp;
        end else begin
          second_age_nxt[q] = AGE_W'(2'd2);
        end
      end else if (wq_cnt_r[q] > WCNT_W'(1'b1)) begin
        second_age_nxt[q] = second_age_r[q] + 1'b1;
      end else begin
        second_age_nxt[q] = AGE_W'(2'd2);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned q = 0; q < WQ_N; q++) begin
        second_age_r[q] <= AGE_W'(2'd2);
      end
    end else begin
      for (int unsigned q = 0; q < WQ_N; q++) begin
        second_age_r[q] <= second_age_nxt[q];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aged_r <= '0;
      for (int unsigned q = 0; q < WQ_N; q++) begin
        beats_r[q] <= '0;
      end
    end else begin
      aged_r <= aged_nxt;
      for (int unsigned q = 0; q < WQ_N; q++) begin
        beats_r[q] <= beats_nxt[q];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Grant choice
  // ---------------------------------------------------------------------
  logic [WQ_N-1:0] gcand;
  logic [WQ_N-1:0] gold;
  logic [WQ_N-1:0] gsel;

  always_comb begin
    gcand = wq_nz & i_room;
    gold  = gcand & wq_old;
    gsel  = '0;
    if (gold != '0) begin
      for (int unsigned q = 0; q < WQ_N; q++) begin
        gsel[q] = gold[q];
        for (int unsigned r = 0; r < WQ_N; r++) begin
          if (r != q && gold[r] && beats_r[r][q]) begin
            gsel[q] = 1'b0;
          end
        end
      end
    end else if (gcand[2]) begin
      gsel[2] = 1'b1;
    end else if (gcand[1]) begin
      gsel[1] = 1'b1;
    end else if (gcand[0]) begin
      gsel[0] = 1'b1;
    end else begin
      gsel[WQ_AMO] = gcand[WQ_AMO];
    end
  end

  assign o_gsel = gsel;
  assign o_grant_cand = (gcand != '0);

  // Granted source and class
  logic [WQ_N-1:0] grant_q;
  src_t grant_src;
  logic [1:0] grant_cls;

  assign grant_q = i_grant_now ? gsel : '0;

  always_comb begin
    grant_src = '0;
    grant_cls = '0;
    for (int unsigned q = 0; q < WQ_N; q++) begin
      if (gsel[q]) begin
        grant_src = grant_src | wq_head[q];
      end
    end
    if (gsel[1]) begin
      grant_cls = 2'd1;
    end else if (gsel[2]) begin
      grant_cls = 2'd2;
    end
  end

  assign o_grant_src = grant_src;
  assign o_grant_cls = grant_cls;

  // ---------------------------------------------------------------------
  // Retry counts, and the wait-queue pushes they cause. One RSP leaves a
  // cycle, so at most one queue is pushed a cycle.
  // ---------------------------------------------------------------------
  // The counts take a retry a cycle late, from the registered one-hot bit
  // of its source and the source's class, so the pick reaches only those
  // flops and the queue push. Until then every read of a count adds the
  // late retry back.
  logic [AGENTS-1:0] late_hit_r;
  logic late_amo_r;
  logic [1:0] late_cls_r;
  logic late_amo;
  logic [1:0] late_cls;
  logic [QOS_CLASSES-1:0][AGENTS-1:0] late_up;
  logic [AGENTS-1:0] late_up_amo;

  always_comb begin
    late_amo = 1'b0;
    late_cls = '0;
    for (int unsigned s = 0; s < AGENTS; s++) begin
      late_amo = late_amo || (i_retry_hit[s] && i_head_amo[s]);
      late_cls = late_cls | (i_retry_hit[s] ? i_head_cls[s] : 2'd0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_hit_r <= '0;
      late_amo_r <= 1'b0;
      late_cls_r <= '0;
    end else begin
      late_hit_r <= i_retry_hit;
      late_amo_r <= late_amo;
      late_cls_r <= late_cls;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
        late_up[c][s] = late_hit_r[s] && !late_amo_r && (late_cls_r == 2'(c));
      end
      late_up_amo[s] = late_hit_r[s] && late_amo_r;
    end
  end

  // Whether the retried source waits in its queue yet, found with its
  // one-hot bit so that no encoder, select or late flag of the winner
  // follows the pick
  logic [WQ_N-1:0] retry_first;

  always_comb begin
    retry_first = '0;
    for (int unsigned s = 0; s < AGENTS; s++) begin
      for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
        retry_first[c] = retry_first[c] || (i_retry_hit[s] && !i_head_amo[s] &&
            (i_head_cls[s] == 2'(c)) && (retry_r[s][c] == '0) && !late_up[c][s]);
      end
      retry_first[WQ_AMO] = retry_first[WQ_AMO] || (i_retry_hit[s] && i_head_amo[s] &&
          (amo_retry_r[s] == '0) && !late_up_amo[s]);
    end
  end

  // Whether each queue's head has a late retry in that queue
  logic [WQ_N-1:0] head_late;

  always_comb begin
    for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
      head_late[c] = ((late_up[c] & wq_head_hit[c]) != '0);
    end
    head_late[WQ_AMO] = ((late_up_amo & wq_head_hit[WQ_AMO]) != '0);
  end

  // A grant never goes beside a retry. A granted source goes to the back
  // again if its count is above one, or above zero with a late retry.
  always_comb begin
    wq_push = retry_first;
    wq_pop = grant_q;
    wq_push_src = i_retry_src;
    if (i_grant_now) begin
      wq_push_src = grant_src;
      if (gsel[WQ_AMO]) begin
        wq_push[WQ_AMO] = (amo_retry_r[grant_src] != RETRY_W'(1'b1));
        if (head_late[WQ_AMO]) begin
          wq_push[WQ_AMO] = (amo_retry_r[grant_src] != '0);
        end
      end else begin
        for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
          if (grant_cls == 2'(c)) begin
            wq_push[c] = (retry_r[grant_src][c] != RETRY_W'(1'b1));
            if (head_late[c]) begin
              wq_push[c] = (retry_r[grant_src][c] != '0);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
          retry_r[s][c] <= '0;
        end
        amo_retry_r[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
          retry_r[s][c] <= step(retry_r[s][c], late_up[c][s], grant_q[c] && wq_head_hit[c][s]);
        end
        amo_retry_r[s] <= step(
            amo_retry_r[s], late_up_amo[s], grant_q[WQ_AMO] && wq_head_hit[WQ_AMO][s]
        );
      end
    end
  end

  // ---------------------------------------------------------------------
  // Grants each source holds, from the grant to the allocation of the
  // resend that uses it. The flags are registered from the next counts, so
  // the heads' grant check reads flops.
  // ---------------------------------------------------------------------
  localparam int unsigned OPEN_W = $clog2(TRACKERS + 1);
  localparam int unsigned AMO_OPEN_W = $clog2(AMO_CAP + 1);

  logic [OPEN_W-1:0] open_r[AGENTS][QOS_CLASSES];
  logic [AMO_OPEN_W-1:0] amo_open_r[AGENTS];
  logic [AGENTS-1:0][WQ_N-1:0] open_nz_r;
  logic [AGENTS-1:0][WQ_N-1:0] open_up;
  logic [AGENTS-1:0][WQ_N-1:0] open_down;

  always_comb begin
    for (int unsigned s = 0; s < AGENTS; s++) begin
      for (int unsigned q = 0; q < WQ_N; q++) begin
        open_up[s][q] = grant_q[q] && wq_head_hit[q][s];
      end
      for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
        open_down[s][c] = i_use_hit[s] && !i_use_amo && (i_use_cls == 2'(c));
      end
      open_down[s][WQ_AMO] = i_use_hit[s] && i_use_amo;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_nz_r <= '0;
      for (int unsigned s = 0; s < AGENTS; s++) begin
        for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
          open_r[s][c] <= '0;
        end
        amo_open_r[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < AGENTS; s++) begin
        for (int unsigned c = 0; c < QOS_CLASSES; c++) begin
          if (open_up[s][c] && !open_down[s][c]) begin
            open_r[s][c] <= open_r[s][c] + 1'b1;
          end else if (open_down[s][c] && !open_up[s][c]) begin
            open_r[s][c] <= open_r[s][c] - 1'b1;
          end
          open_nz_r[s][c] <= open_up[s][c] || (open_r[s][c] > OPEN_W'(1'b1)) ||
              (open_nz_r[s][c] && !open_down[s][c]);
        end
        if (open_up[s][WQ_AMO] && !open_down[s][WQ_AMO]) begin
          amo_open_r[s] <= amo_open_r[s] + 1'b1;
        end else if (open_down[s][WQ_AMO] && !open_up[s][WQ_AMO]) begin
          amo_open_r[s] <= amo_open_r[s] - 1'b1;
        end
        open_nz_r[s][WQ_AMO] <= open_up[s][WQ_AMO] || (amo_open_r[s] > AMO_OPEN_W'(1'b1)) ||
            (open_nz_r[s][WQ_AMO] && !open_down[s][WQ_AMO]);
      end
    end
  end

  assign o_grant_open = open_nz_r;

  // Wait queues. wq_age_r is the age of the head, in cycles since it
  // started waiting.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
      for (int unsigned q = 0; q < WQ_N; q++) begin
        wq_rd_r[q]  <= '0;
        wq_rd2_r[q] <= next_wptr(next_wptr('0));
        wq_wr_r[q]  <= '0;
        wq_cnt_r[q] <= '0;
        wq_nz_r[q]  <= 1'b0;
        wq_age_r[q] <= '0;
      end
    end else begin
      now_r <= now_r + 1'b1;
      for (int unsigned q = 0; q < WQ_N; q++) begin
        if (wq_push[q]) begin
          wq_wr_r[q] <= next_wptr(wq_wr_r[q]);
        end
        if (wq_pop[q]) begin
          wq_rd_r[q]  <= next_wptr(wq_rd_r[q]);
          wq_rd2_r[q] <= next_wptr(wq_rd2_r[q]);
        end
        wq_cnt_r[q] <= step_cnt(wq_cnt_r[q], wq_push[q], wq_pop[q]);
        wq_nz_r[q]  <= wq_push[q] || (wq_cnt_r[q] > WCNT_W'(1'b1)) || (wq_nz[q] && !wq_pop[q]);
        if (wq_pop[q]) begin
          if (wq_cnt_r[q] > WCNT_W'(1'b1)) begin
            wq_age_r[q] <= second_age_r[q];
          end else begin
            wq_age_r[q] <= AGE_W'(wq_push[q]);
          end
        end else if (wq_nz[q]) begin
          if (wq_age_r[q] != '1) begin
            wq_age_r[q] <= wq_age_r[q] + 1'b1;
          end
        end else begin
          wq_age_r[q] <= AGE_W'(wq_push[q]);
        end
      end
    end
  end

  // Wait-queue storage holds no control state. The slot past the tail is
  // written in every cycle and counts only once the push moves the tail,
  // so the late push selects no write enable. A full queue's tail slot is
  // its head, which is written only as it is popped.
  always_ff @(posedge i_clk) begin
    for (int unsigned q = 0; q < WQ_N; q++) begin
      if ((wq_cnt_r[q] != WCNT_W'(AGENTS)) || wq_pop[q]) begin
        wq_mem_r[q][wq_wr_r[q]] <= '{src: wq_push_src, stamp: now_r};
      end
    end
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_retry_grant_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_grant_now && (i_retry_hit != '0)));
  a_retry_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_retry_hit
  ) && ((i_retry_hit == '0) || i_retry_hit[i_retry_src]));
  a_grant_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_now |-> o_grant_cand);

  for (genvar s = 0; s < AGENTS; s++) begin : g_src_asserts
    a_retry_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        retry_r[s][0] != '1 && retry_r[s][1] != '1 && retry_r[s][2] != '1 &&
        amo_retry_r[s] != '1);
    // A resend uses only a grant its own source holds
    a_open_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (open_down[s] & ~open_nz_r[s]) == '0);
    a_open_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (open_nz_r[s][0] == (open_r[s][0] != '0)) && (open_nz_r[s][1] == (open_r[s][1] != '0)) &&
        (open_nz_r[s][2] == (open_r[s][2] != '0)) &&
        (open_nz_r[s][WQ_AMO] == (amo_open_r[s] != '0)));
    a_open_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        open_r[s][0] != '1 && open_r[s][1] != '1 && open_r[s][2] != '1 &&
        amo_open_r[s] != '1);
  end

  for (genvar q = 0; q < WQ_N; q++) begin : g_wq_asserts
    a_wq_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wq_push[q] |-> (wq_cnt_r[q] < WCNT_W'(AGENTS)) || wq_pop[q]);
    a_wq_rd2 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_rd2_r[q] == next_wptr(
        next_wptr(wq_rd_r[q])
    ));
    a_wq_nz :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_nz_r[q] == (wq_cnt_r[q] != '0));
    a_wq_pop_nonempty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_pop[q] |-> wq_nz[q]);

    a_second_age :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wq_cnt_r[q] > WCNT_W'(1'b1) |->
        second_age_r[q] == AGE_W'(now_r + 1'b1 - wq_mem_r[q][next_wptr(
        wq_rd_r[q]
    )].stamp));

    // Registered flags agree with the head ages
    a_aged_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_nz[q] && $past(
        i_rst_n
    ) && $stable(
        i_age_limit
    ) |-> aged_r[q] == (wq_age_r[q] >= i_age_limit));
    for (genvar r = 0; r < WQ_N; r++) begin : g_order_asserts
      if (r != q) begin : g_pair
        a_age_order :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            wq_nz[q] && wq_nz[r] |-> beats_r[r][q] == ((wq_age_r[r] > wq_age_r[q]) ||
            ((wq_age_r[r] == wq_age_r[q]) && (rank[r] > rank[q]))));
      end
    end
  end
`endif

endmodule
