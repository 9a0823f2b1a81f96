// Write sources of the data buffer. Memory and DATA in beats queue per
// bank, I/O beats are combined per slot beat and queued once, and atomic
// results wait in their own queue. Each queue offers its head to the bank
// it names; an empty queue passes its input straight through, except that
// DATA in beats are registered at the port first. Memory and DATA in beats
// are held off at their ports by a registered hold that counts the beats
// already taken, so their queues never fill past their depth.
module pvh_data_in
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot generation as writes arriving now must carry it
    input logic [TRACKERS-1:0] i_gen,

    // Memory read data
    input logic                         i_lr_valid,
    input logic  [$clog2(TRACKERS)-1:0] i_lr_slot,
    input logic                         i_lr_beat,
    input logic                         i_lr_poison,
    input beat_t                        i_lr_data,

    // DATA in, already checked against the trackers that expect it, and
    // the drop of the beat in the port register
    input logic                         i_dat_valid,
    input logic                         i_dat_drop,
    input logic  [$clog2(TRACKERS)-1:0] i_dat_slot,
    input logic                         i_dat_beat,
    input logic                         i_dat_poison,
    input beat_t                        i_dat_data,

    // I/O write data
    input logic                         i_io_valid,
    input logic  [$clog2(TRACKERS)-1:0] i_io_slot,
    input logic                         i_io_beat,
    input beat_t                        i_io_data,
    input strb_t                        i_io_strb,
    input logic                         i_io_last,

    // Atomic result write
    input logic                              i_amo_valid,
    input logic       [$clog2(TRACKERS)-1:0] i_amo_slot,
    input dword_idx_t                        i_amo_dword,
    input logic                              i_amo_en,
    input logic       [                63:0] i_amo_data,

    // Queue heads per bank, one per source: memory, DATA in, I/O, atomic
    output logic  [BEATS-1:0][3:0]                       o_valid,
    output logic  [BEATS-1:0][3:0]                       o_urgent,  // nearly full
    output logic  [BEATS-1:0][3:0][$clog2(TRACKERS)-1:0] o_slot,
    output logic  [BEATS-1:0][3:0]                       o_gen,
    output logic  [BEATS-1:0][3:0]                       o_poison,
    output logic  [BEATS-1:0][3:0]                       o_last,    // I/O data complete after it
    output logic  [BEATS-1:0][3:0]                       o_amo,     // overwrite valid bytes too
    output logic  [BEATS-1:0][3:0]                       o_en,      // atomic: 0 leaves the slot
    output strb_t [BEATS-1:0][3:0]                       o_strb,
    output beat_t [BEATS-1:0][3:0]                       o_data,
    input  logic  [BEATS-1:0][3:0]                       i_pop,

    // Memory R and DATA in held off at their ports
    output logic o_lr_hold,
    output logic o_dat_hold,

    // A beat arrived at a full queue and was lost
    output logic [5:0] o_overflow
);

  localparam int unsigned SLOT_W = $clog2(TRACKERS);
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS = BEAT_W / WORD_W;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned AMO_CNT_W = $clog2(AMO_CAP + 1);
  localparam int unsigned COMB_WAIT = 4;

  localparam int unsigned SRC_LR = 0;
  localparam int unsigned SRC_DAT = 1;
  localparam int unsigned SRC_IO = 2;
  localparam int unsigned SRC_AMO = 3;
  localparam int unsigned BANKED_SRCS = 2;
  localparam int unsigned Q_IO = BANKED_SRCS * BEATS;
  localparam int unsigned Q_AMO = Q_IO + 1;

  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    slot_t slot;
    logic  gen;
    logic  beat;
    logic  poison;
    logic  last;
    logic  amo;
    logic  en;
    strb_t strb;
    beat_t data;
  } wr_t;

  typedef struct packed {
    slot_t             slot;
    logic              gen;
    dword_idx_t        dword;
    logic              en;
    logic [WORD_W-1:0] data;
  } amo_wr_t;


  wr_t [BEATS-1:0][3:0] head;
  logic [BANKED_SRCS-1:0] in_arrive;
  logic [BANKED_SRCS-1:0][BEATS-1:0] in_taken;
  logic [BANKED_SRCS-1:0][BEATS-1:0] q_near;
  logic [BANKED_SRCS-1:0][BEATS-1:0][CNT_W-1:0] q_counts;
  logic [BANKED_SRCS-1:0] hold_r;
  logic [BEATS-1:0] io_first;
  wr_t [BANKED_SRCS-1:0] in_wr;
  logic dat_valid_r;
  wr_t dat_r;

  // DATA in port register. The beat takes its slot generation at the port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dat_valid_r <= 1'b0;
    end else begin
      dat_valid_r <= i_dat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dat_valid) begin
      dat_r <= '{
          slot: i_dat_slot,
          gen: i_gen[i_dat_slot],
          beat: i_dat_beat,
          poison: i_dat_poison,
          last: 1'b0,
          amo: 1'b0,
          en: 1'b1,
          strb: '1,
          data: i_dat_data
      };
    end
  end

  // The reset gates only the push. The cut-through to the bank pipelines
  // goes without it, because the reset pin arrives late and every control
  // register that the cut-through reaches is held in reset anyway.
  assign in_arrive[SRC_LR] = i_lr_valid;
  assign in_arrive[SRC_DAT] = dat_valid_r && !i_dat_drop;

  assign in_wr[SRC_LR] = '{
          slot: i_lr_slot,
          gen: i_gen[i_lr_slot],
          beat: i_lr_beat,
          poison: i_lr_poison,
          last: 1'b0,
          amo: 1'b0,
          en: 1'b1,
          strb: '1,
          data: i_lr_data
      };
  assign in_wr[SRC_DAT] = dat_r;

  // Beats taken at the ports in the cycle before, for the holds. A DATA in
  // beat counts before its late drop, so the hold sees registers alone.
  for (genvar bank = 0; bank < BEATS; bank++) begin : g_taken
    assign in_taken[SRC_LR][bank]  = i_lr_valid && (i_lr_beat == (bank != 0));
    assign in_taken[SRC_DAT][bank] = dat_valid_r && (dat_r.beat == (bank != 0));
  end

  // Memory and DATA in queue per bank, so that a beat waiting for a busy
  // bank holds up none for the other
  for (genvar src = 0; src < BANKED_SRCS; src++) begin : g_src
    for (genvar bank = 0; bank < BEATS; bank++) begin : g_bank
      localparam int unsigned Q = src * BEATS + bank;

      logic             q_arrive;
      logic             q_in;
      logic             q_push;
      logic             q_pop;
      logic             q_full;
      logic             q_empty;
      wr_t              q_head;
      logic [CNT_W-1:0] q_count;

      assign q_arrive = in_arrive[src] && (in_wr[src].beat == (bank != 0));
      assign q_in = i_rst_n && q_arrive;
      assign q_pop = i_pop[bank][src] && !q_empty;
      assign q_push = q_in && !(q_empty && i_pop[bank][src]);
      assign o_overflow[Q] = q_push && q_full && !q_pop;

      pvh_fifo #(
          .WIDTH($bits(wr_t)),
          .DEPTH(DEPTH)
      ) u_queue (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_push (q_push && !o_overflow[Q]),
          .i_data (in_wr[src]),
          .o_full (q_full),
          .i_pop  (q_pop),
          .o_data (q_head),
          .o_empty(q_empty),
          .o_count(q_count)
      );

      assign o_urgent[bank][src] = (q_count >= CNT_W'(DEPTH - 1)) && !io_first[bank];
      assign o_valid[bank][src] = !q_empty || q_arrive;
      assign head[bank][src] = q_empty ? in_wr[src] : q_head;

      // Entries, the beat arriving now and the one the open port may take
      // now. The port stays open in the next cycle only if one more beat
      // would still fit, counting no pop.
      assign q_counts[src][bank] = q_count;
      assign q_near[src][bank] = (32'(q_count) + 32'(in_taken[src][bank]) + 32'(!hold_r[src]))
          >= DEPTH;
    end
  end

  // Port holds. A beat taken while the port is open reaches its queue one
  // cycle later, so the hold is decided from the count, the arriving beat
  // and the port's own state. The bank of the next beat is not known, so
  // either bank's queue closes the port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else begin
      for (int unsigned src = 0; src < BANKED_SRCS; src++) begin
        hold_r[src] <= (q_near[src] != '0);
      end
    end
  end

  assign o_lr_hold  = hold_r[SRC_LR];
  assign o_dat_hold = hold_r[SRC_DAT];

  // ---------------------------------------------------------------------
  // I/O write combining. Narrow W beats that fill one beat of a slot merge
  // here, because each would otherwise cost the bank a read-modify-write
  // and the port cannot be held off. The register flushes on the last
  // beat, on a beat for another place, or after COMB_WAIT idle cycles.
  // ---------------------------------------------------------------------
  logic                            io_in;
  wr_t                             io_new;
  logic                            comb_valid_r;
  wr_t                             comb_r;
  logic  [$clog2(COMB_WAIT+1)-1:0] comb_idle_r;
  logic                            comb_match;
  logic                            comb_flush;
  beat_t                           comb_merged;

  assign io_in = i_rst_n && i_io_valid;
  assign io_new = '{
          slot: i_io_slot,
          gen: i_gen[i_io_slot],
          beat: i_io_beat,
          poison: 1'b0,
          last: i_io_last,
          amo: 1'b0,
          en: 1'b1,
          strb: i_io_strb,
          data: i_io_data
      };

  assign comb_match = comb_valid_r && io_in && !comb_r.last && (io_new.slot == comb_r.slot) &&
      (io_new.beat == comb_r.beat) && (io_new.gen == comb_r.gen);
  assign comb_flush = comb_valid_r && (comb_r.last || (io_in && !comb_match) ||
      (32'(comb_idle_r) == COMB_WAIT));

  // The first writer of a byte wins here as in the banks
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
      comb_merged[byte_index*8+:8] = comb_r.strb[byte_index] ?
          comb_r.data[byte_index*8+:8] : io_new.data[byte_index*8+:8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comb_valid_r <= 1'b0;
      comb_idle_r  <= '0;
    end else begin
      if (io_in) begin
        comb_valid_r <= 1'b1;
        comb_idle_r  <= '0;
      end else if (comb_flush) begin
        comb_valid_r <= 1'b0;
      end else if (comb_valid_r) begin
        comb_idle_r <= comb_idle_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (comb_match) begin
      comb_r.data <= comb_merged;
      comb_r.strb <= comb_r.strb | io_new.strb;
      comb_r.last <= io_new.last;
    end else if (io_in) begin
      comb_r <= io_new;
    end
  end

  // Combined I/O beats
  logic             io_pop;
  logic             io_q_push;
  logic             io_q_pop;
  logic             io_q_full;
  logic             io_q_empty;
  logic             io_head_valid;
  wr_t              io_q_head;
  wr_t              io_head;
  logic [CNT_W-1:0] io_q_count;

  assign io_pop = i_pop[0][SRC_IO] || i_pop[1][SRC_IO];
  assign io_q_pop = io_pop && !io_q_empty;
  assign io_q_push = comb_flush && !(io_q_empty && io_pop);
  assign o_overflow[Q_IO] = io_q_push && io_q_full && !io_q_pop;

  pvh_fifo #(
      .WIDTH($bits(wr_t)),
      .DEPTH(DEPTH)
  ) u_io_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (io_q_push && !o_overflow[Q_IO]),
      .i_data (comb_r),
      .o_full (io_q_full),
      .i_pop  (io_q_pop),
      .o_data (io_q_head),
      .o_empty(io_q_empty),
      .o_count(io_q_count)
  );

  assign io_head_valid = !io_q_empty || comb_flush;
  assign io_head = io_q_empty ? comb_r : io_q_head;

  // Memory and DATA in beats are held off at their ports, but I/O beats
  // cannot be, so a nearly full I/O queue takes the urgency of its head's
  // bank from the other queues. It comes from registers alone, because a
  // nearly full queue's head is its stored entry.
  for (genvar bank = 0; bank < BEATS; bank++) begin : g_io_first
    assign io_first[bank] = (io_q_count >= CNT_W'(DEPTH - 1)) && (io_q_head.beat == (bank != 0));
  end

  // ---------------------------------------------------------------------
  // Atomic writes: at most one per atomic in flight, so the queue never
  // fills
  // ---------------------------------------------------------------------
  amo_wr_t                 amo_in;
  amo_wr_t                 amo_q_head;
  amo_wr_t                 amo_cur;
  wr_t                     amo_head;
  logic                    amo_in_valid;
  logic                    amo_pop;
  logic                    amo_q_push;
  logic                    amo_q_pop;
  logic                    amo_q_full;
  logic                    amo_q_empty;
  logic                    amo_head_valid;
  logic    [AMO_CNT_W-1:0] amo_q_count;

  assign amo_in_valid = i_rst_n && i_amo_valid;
  assign amo_in = '{
          slot: i_amo_slot,
          gen: i_gen[i_amo_slot],
          dword: i_amo_dword,
          en: i_amo_en,
          data: i_amo_data
      };
  assign amo_pop = i_pop[0][SRC_AMO] || i_pop[1][SRC_AMO];
  assign amo_q_pop = amo_pop && !amo_q_empty;
  assign amo_q_push = amo_in_valid && !(amo_q_empty && amo_pop);
  assign o_overflow[Q_AMO] = amo_q_push && amo_q_full && !amo_q_pop;

  pvh_fifo #(
      .WIDTH($bits(amo_wr_t)),
      .DEPTH(AMO_CAP)
  ) u_amo_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (amo_q_push && !o_overflow[Q_AMO]),
      .i_data (amo_in),
      .o_full (amo_q_full),
      .i_pop  (amo_q_pop),
      .o_data (amo_q_head),
      .o_empty(amo_q_empty),
      .o_count(amo_q_count)
  );

  assign amo_head_valid = !amo_q_empty || amo_in_valid;
  assign amo_cur = amo_q_empty ? amo_in : amo_q_head;
  assign amo_head = '{
          slot: amo_cur.slot,
          gen: amo_cur.gen,
          beat: amo_cur.dword[2],
          poison: 1'b0,
          last: 1'b0,
          amo: 1'b1,
          en: amo_cur.en,
          strb: strb_t'({WORD_BYTES{1'b1}}) << {amo_cur.dword[1:0], 3'd0},
          data: {WORDS{amo_cur.data}}
      };

  // ---------------------------------------------------------------------
  // Heads
  // ---------------------------------------------------------------------
  for (genvar bank = 0; bank < BEATS; bank++) begin : g_head
    assign o_valid[bank][SRC_IO] = io_head_valid && (io_head.beat == (bank != 0));
    assign o_urgent[bank][SRC_IO] = (io_q_count >= CNT_W'(DEPTH - 1));
    assign head[bank][SRC_IO] = io_head;
    assign o_valid[bank][SRC_AMO] = amo_head_valid && (amo_head.beat == (bank != 0));
    assign o_urgent[bank][SRC_AMO] = (amo_q_count >= AMO_CNT_W'(AMO_CAP - 1)) && !io_first[bank];
    assign head[bank][SRC_AMO] = amo_head;

    for (genvar src = 0; src < 4; src++) begin : g_field
      assign o_slot[bank][src] = head[bank][src].slot;
      assign o_gen[bank][src] = head[bank][src].gen;
      assign o_poison[bank][src] = head[bank][src].poison;
      assign o_last[bank][src] = head[bank][src].last;
      assign o_amo[bank][src] = head[bank][src].amo;
      assign o_en[bank][src] = head[bank][src].en;
      assign o_strb[bank][src] = head[bank][src].strb;
      assign o_data[bank][src] = head[bank][src].data;
    end
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pop_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_pop & ~o_valid) == '0);
  a_one_pop_per_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_pop[0][SRC_IO] && i_pop[1][SRC_IO]) && !(i_pop[0][SRC_AMO] && i_pop[1][SRC_AMO]));
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_overflow == '0);
  a_io_first_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (io_first != '0) |-> io_head_valid && (io_first[io_head.beat] && !io_first[!io_head.beat]));
  a_drop_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dat_drop |-> dat_valid_r);
  a_dat_taken_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dat_valid |-> !hold_r[SRC_DAT]);
  a_lr_taken_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lr_valid |-> $past(!hold_r[SRC_LR]));
  // The count, the arriving beat and an open port fit in the queue. This
  // holds by induction and gives the absence of overflow.
  for (genvar src = 0; src < BANKED_SRCS; src++) begin : g_fit
    for (genvar bank = 0; bank < BEATS; bank++) begin : g_bank
      a_queue_fits :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          32'(q_counts[src][bank]) + 32'(in_taken[src][bank]) + 32'(!hold_r[src]) <= DEPTH);
    end
  end
`endif

endmodule
