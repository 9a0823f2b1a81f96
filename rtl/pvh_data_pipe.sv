// Write and read pipeline of one data-buffer bank. The select stage picks
// one queued write a cycle and registers it; the next stage looks up the
// slot's valid bytes and either writes an empty beat directly, drops a
// stale or redundant write, or reads the beat for a merge. The read port
// also serves the I/O, atomic, memory-write and send reads. Read data comes
// out corrected one cycle after the read, and a merge writes its combined
// beat one cycle later. The memory beat of a stash read is a copy beat. It
// fills the bytes that are not valid but claims none, and a later write
// into a beat that holds copy bytes merges, so the copy's bytes stay.
module pvh_data_pipe
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned BANK     = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Queue heads for this bank: memory, DATA in, I/O and atomic
    input  logic  [3:0]                       i_head_valid,
    input  logic  [3:0]                       i_head_urgent,
    input  logic  [3:0][$clog2(TRACKERS)-1:0] i_head_slot,
    input  logic  [3:0]                       i_head_gen,
    input  logic  [3:0]                       i_head_poison,
    input  logic  [3:0]                       i_head_last,
    input  logic  [3:0]                       i_head_amo,
    input  logic  [3:0]                       i_head_en,
    input  strb_t [3:0]                       i_head_strb,
    input  beat_t [3:0]                       i_head_data,
    output logic  [3:0]                       o_pop,

    // Slot state of this bank, and the slot cleared this cycle
    input strb_t [        TRACKERS-1:0] i_valid,
    input logic  [        TRACKERS-1:0] i_gen,
    input logic  [        TRACKERS-1:0] i_clear_onehot,

    // Slots whose memory read serves the stash copy alone, and slots whose
    // beat in this bank holds the copy's bytes
    input logic [TRACKERS-1:0] i_stash_rd,
    input logic [TRACKERS-1:0] i_copy,

    // Other reads, in priority order around the merge read
    input  logic                        i_port_asked,  // I/O or atomic read requested
    input  logic                        i_io_take,
    input  logic [$clog2(TRACKERS)-1:0] i_io_slot,
    input  logic                        i_amo_take,
    input  logic [$clog2(TRACKERS)-1:0] i_amo_slot,
    input  logic                        i_lw_take,
    input  logic [$clog2(TRACKERS)-1:0] i_lw_slot,
    input  logic                        i_send_read,
    input  logic                        i_send_take,
    input  logic [$clog2(TRACKERS)-1:0] i_send_slot,
    output logic                        o_port_used,
    output logic                        o_merge_due,

    // Write stage
    output logic                         o_x_go,
    output logic                         o_x_claim,
    output logic                         o_x_full,
    output logic                         o_x_merge_take,
    output logic                         o_x_stale,
    output logic                         o_x_from_memory,
    output logic                         o_x_from_io,
    output logic                         o_x_io_valid,  // an I/O beat waits here
    output logic                         o_x_copy,
    output logic  [$clog2(TRACKERS)-1:0] o_x_slot,
    output logic  [        TRACKERS-1:0] o_x_onehot,
    output strb_t                        o_x_eff,
    output logic                         o_x_poison,
    output logic                         o_x_last,
    output logic                         o_x_amo,
    output logic                         o_x_en,
    output beat_t                        o_x_data,

    // RAM ports of the bank
    output logic                              o_re,
    output logic  [$clog2(TRACKERS)-1:0]      o_raddr,
    output logic                              o_we,
    output logic  [$clog2(TRACKERS)-1:0]      o_waddr,
    output beat_t                             o_wdata,
    input  beat_t                             i_rdata,
    input  logic  [                 3:0]      i_corrected,
    input  logic  [                 3:0]      i_uncorrectable,
    input  logic  [                 3:0][7:0] i_syndrome,

    // Read results, one cycle after the read
    output logic                         o_rd_merge,
    output logic  [$clog2(TRACKERS)-1:0] o_rd_slot,
    output strb_t                        o_rd_live,
    output logic                         o_rd_corr,
    output logic                         o_rd_unc,
    output logic                         o_rd_copy_unc,
    output logic  [                 2:0] o_rd_corr_words,
    output logic  [                 2:0] o_rd_unc_words,
    output logic  [                15:0] o_rd_info,

    // Merge write stage
    output logic                        o_r2_valid,
    output logic [$clog2(TRACKERS)-1:0] o_r2_slot
);

  localparam int unsigned SLOT_W = $clog2(TRACKERS);
  localparam int unsigned SRCS = 4;
  localparam int unsigned SRC_LR = 0;
  localparam int unsigned SRC_IO = 2;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS = BEAT_W / WORD_W;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned WORD_CNT_W = 3;

  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    slot_t slot;
    logic  gen;
    logic  poison;
    logic  last;
    logic  amo;
    logic  en;
    strb_t strb;
    beat_t data;
  } wr_t;

  typedef enum logic [2:0] {
    RD_NONE = 3'd0,
    RD_MERGE = 3'd1,
    RD_SEND = 3'd2,
    RD_LW = 3'd3,
    RD_IO = 3'd4,
    RD_AMO = 3'd5
  } rd_kind_e;

  wr_t      [    SRCS-1:0] head;
  logic     [    SRCS-1:0] cand_pick;
  logic     [    SRCS-1:0] grant;
  logic                    sel_any;
  logic     [         1:0] sel_index;
  logic                    sel_load;
  wr_t                     sel_wr;

  logic                    x_valid_r;
  logic                    x_from_memory_r;
  logic                    x_from_io_r;
  wr_t                     x_r;
  strb_t                   sel_old;
  logic                    sel_copy;
  logic                    sel_copy_old;
  logic                    sel_gen_off;
  strb_t                   x_old_r;
  logic                    x_copy_r;
  logic                    x_copy_old_r;
  logic                    x_gen_off_r;
  logic     [TRACKERS-1:0] x_onehot_r;
  logic                    sel_clear;
  logic                    x_clear;
  strb_t                   x_old;
  strb_t                   x_eff;
  strb_t                   x_cover;
  logic                    x_stale;
  logic                    x_nop;
  logic                    x_merge;
  logic                    x_direct;
  logic                    x_busy;
  logic                    x_go;

  rd_kind_e                rd_kind_r;
  slot_t                   rd_slot_r;
  beat_t                   merge_data_r;
  strb_t                   merge_eff_r;
  logic                    dw_valid_r;
  slot_t                   dw_slot_r;
  strb_t                   dw_eff_r;
  logic                    r2_valid_r;
  slot_t                   r2_slot_r;
  beat_t                   r2_data_r;
  logic                    rd_merge;

  assign rd_merge = (rd_kind_r == RD_MERGE);

  always_comb begin
    for (int unsigned src = 0; src < SRCS; src++) begin
      head[src] = '{
          slot: i_head_slot[src],
          gen: i_head_gen[src],
          poison: i_head_poison[src],
          last: i_head_last[src],
          amo: i_head_amo[src],
          en: i_head_en[src],
          strb: i_head_strb[src],
          data: i_head_data[src]
      };
    end
  end

  // ---------------------------------------------------------------------
  // Select: nearly full queues first, then memory data, which may cut
  // through. A nearly full I/O queue leaves the others not urgent (see
  // pvh_data_in).
  // ---------------------------------------------------------------------
  assign cand_pick = ((i_head_valid & i_head_urgent) != '0) ? (i_head_valid & i_head_urgent) :
      i_head_valid[SRC_LR] ? SRCS'(1 << SRC_LR) : i_head_valid;

  pvh_arb_rr #(
      .N(SRCS)
  ) u_src_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (cand_pick),
      .i_advance(sel_load),
      .o_grant  (grant),
      .o_index  (sel_index),
      .o_valid  (sel_any)
  );

  always_comb begin
    sel_wr = '0;
    for (int unsigned src = 0; src < SRCS; src++) begin
      sel_wr = sel_wr | (head[src] & wr_t'({$bits(wr_t) {grant[src]}}));
    end
  end

  assign sel_load = sel_any && (!x_valid_r || x_go);
  assign o_pop = sel_load ? grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r <= 1'b0;
    end else if (sel_load) begin
      x_valid_r <= 1'b1;
    end else if (x_go) begin
      x_valid_r <= 1'b0;
    end
  end

  // The clear comes one-hot, so the write stage's stale check is an AND
  // with its own one-hot slot rather than a compare on a widely shared slot
  assign sel_clear = i_clear_onehot[sel_wr.slot];
  assign x_clear   = ((i_clear_onehot & x_onehot_r) != '0);

  // The slot's valid bytes are looked up at the select, with this cycle's
  // claim and clear applied, so the write stage starts from a register.
  // Only this stage claims the bank's bytes, so they hold while it waits.
  always_comb begin
    sel_old = i_valid[sel_wr.slot];
    sel_copy_old = i_copy[sel_wr.slot];
    if (x_go && !x_stale && (x_r.slot == sel_wr.slot)) begin
      if (x_copy_r) begin
        sel_copy_old = 1'b1;
      end else if (!x_nop) begin
        sel_old = sel_old | x_eff;
      end
    end
    if (sel_clear) begin
      sel_old = '0;
      sel_copy_old = 1'b0;
    end
  end

  // A memory beat for a slot whose read serves the stash copy alone
  assign sel_copy = (32'(sel_index) == SRC_LR) && i_stash_rd[sel_wr.slot];

  always_ff @(posedge i_clk) begin
    if (sel_load) begin
      x_r             <= sel_wr;
      x_old_r         <= sel_old;
      x_copy_r        <= sel_copy;
      x_copy_old_r    <= sel_copy_old;
      x_onehot_r      <= TRACKERS'(1'b1) << sel_wr.slot;
      x_from_memory_r <= (32'(sel_index) == SRC_LR);
      x_from_io_r     <= (32'(sel_index) == SRC_IO);
    end
  end

  // Whether the write's generation differs from its slot's, kept as a
  // register that follows every clear of the slot, so the write stage does
  // not look the generation up
  assign sel_gen_off = (sel_wr.gen != i_gen[sel_wr.slot]) ^ sel_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_gen_off_r <= 1'b0;
    end else if (sel_load) begin
      x_gen_off_r <= sel_gen_off;
    end else if (x_clear) begin
      x_gen_off_r <= !x_gen_off_r;
    end
  end

  // ---------------------------------------------------------------------
  // Write stage: an empty beat is written at once, a partly valid one is
  // read for a merge
  // ---------------------------------------------------------------------
  assign x_old = x_old_r;
  assign x_eff = x_r.amo ? x_r.strb : (x_r.strb & ~x_old);

  // Bytes already in the RAM row: the valid ones, and every byte of a beat
  // that holds copy bytes, since the copy filled all the others
  assign x_cover = x_old | {STRB_W{x_copy_old_r}};

  // A beat queued for a tracker that has since been freed is dropped, and
  // so is one for a slot being cleared now
  assign x_stale = x_gen_off_r || x_clear;
  assign x_nop = x_stale || (x_eff == '0) || (x_r.amo && !x_r.en);
  assign x_merge = !x_nop && ((x_cover & ~x_eff) != '0);
  assign x_direct = !x_nop && !x_merge;

  // The merge in flight owns the slot's beat until its write
  assign x_busy = (rd_merge && (rd_slot_r == x_r.slot)) || (r2_valid_r && (r2_slot_r == x_r.slot));

  // A merge write in R2 owns the write port; a merge read yields the read
  // port to the I/O and atomic reads. It yields to their requests rather
  // than to their takes, because the takes compare the requested slot
  // with the merges in flight and arrive too late for everything that
  // follows the write stage.
  assign x_go = x_valid_r && (x_nop || (!x_busy && ((x_direct && !r2_valid_r) ||
      (x_merge && !i_port_asked))));

  // A merge read that only the I/O and atomic reads can hold back. It
  // comes from registers, so the memory write can yield to it early.
  assign o_merge_due = x_valid_r && !x_busy && x_merge;

  assign o_x_go = x_go;
  assign o_x_claim = x_go && !x_nop && !x_copy_r;
  assign o_x_full = ((x_old | x_eff) == '1);
  assign o_x_merge_take = x_go && x_merge;
  assign o_x_stale = x_stale;
  assign o_x_from_memory = x_from_memory_r;
  assign o_x_from_io = x_from_io_r;
  assign o_x_io_valid = x_valid_r && x_from_io_r;
  assign o_x_copy = x_copy_r;
  assign o_x_slot = x_r.slot;
  assign o_x_onehot = x_onehot_r;
  assign o_x_eff = x_eff;
  assign o_x_poison = x_r.poison;
  assign o_x_last = x_r.last;
  assign o_x_amo = x_r.amo;
  assign o_x_en = x_r.en;
  assign o_x_data = x_r.data;

  // ---------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------
  assign o_port_used = i_io_take || i_amo_take || (x_go && x_merge);

  // The send slot is the default address, and the send candidate's bank
  // is read whenever the port is free. The send decision waits for the
  // credit check, so it only marks the read as a send and never reaches the
  // RAM's enable.
  always_comb begin
    o_raddr = i_send_slot;
    if (i_io_take) begin
      o_raddr = i_io_slot;
    end else if (i_amo_take) begin
      o_raddr = i_amo_slot;
    end else if (x_go && x_merge) begin
      o_raddr = x_r.slot;
    end else if (i_lw_take) begin
      o_raddr = i_lw_slot;
    end
  end

  assign o_re = o_port_used || i_lw_take || i_send_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_kind_r  <= RD_NONE;
      dw_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
    end else begin
      if (i_io_take) begin
        rd_kind_r <= RD_IO;
      end else if (i_amo_take) begin
        rd_kind_r <= RD_AMO;
      end else if (x_go && x_merge) begin
        rd_kind_r <= RD_MERGE;
      end else if (i_lw_take) begin
        rd_kind_r <= RD_LW;
      end else if (i_send_take) begin
        rd_kind_r <= RD_SEND;
      end else begin
        rd_kind_r <= RD_NONE;
      end
      dw_valid_r <= x_go && x_direct;
      r2_valid_r <= rd_merge;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_slot_r    <= o_raddr;
    merge_data_r <= x_r.data;
    merge_eff_r  <= x_eff;
    dw_slot_r    <= x_r.slot;
    dw_eff_r     <= x_eff;
  end

  // Write port: the merge in R2 first, else a direct write
  assign o_we = r2_valid_r || (x_go && x_direct);
  assign o_waddr = r2_valid_r ? r2_slot_r : x_r.slot;
  assign o_wdata = r2_valid_r ? r2_data_r : x_r.data;

  // ---------------------------------------------------------------------
  // R1: judge only words that hold valid bytes, and for a merge or a send
  // also the words that hold copy bytes alone. Bytes that a write claimed
  // in the read cycle were not in the RAM yet. An uncorrectable copy word
  // spoils only the copy, so it is reported apart from the valid ones.
  // ---------------------------------------------------------------------
  strb_t             claim;
  strb_t             rd_copy;
  logic              copy_read;
  logic  [WORDS-1:0] word_live;
  logic  [WORDS-1:0] word_copy;
  logic  [WORDS-1:0] word_judged;
  logic  [WORDS-1:0] word_corr;
  logic  [WORDS-1:0] word_unc;

  always_comb begin
    claim = '0;
    if (rd_merge) begin
      claim = merge_eff_r;
    end
    if (dw_valid_r && (dw_slot_r == rd_slot_r)) begin
      claim = claim | dw_eff_r;
    end
  end

  assign o_rd_live = i_valid[rd_slot_r] & ~claim;
  assign copy_read = rd_merge || (rd_kind_r == RD_SEND);
  assign rd_copy   = (copy_read && i_copy[rd_slot_r]) ? (~i_valid[rd_slot_r] & ~claim) : '0;

  for (genvar word = 0; word < WORDS; word++) begin : g_live
    assign word_live[word] = (o_rd_live[word*WORD_BYTES+:WORD_BYTES] != '0);
    assign word_copy[word] = (rd_copy[word*WORD_BYTES+:WORD_BYTES] != '0) && !word_live[word];
  end

  assign word_judged = word_live | word_copy;
  assign word_corr = (rd_kind_r != RD_NONE) ? (i_corrected & word_judged) : '0;
  assign word_unc = (rd_kind_r != RD_NONE) ? (i_uncorrectable & word_judged) : '0;

  assign o_rd_merge = rd_merge;
  assign o_rd_slot = rd_slot_r;
  assign o_rd_corr = (word_corr != '0);
  assign o_rd_unc = ((word_unc & word_live) != '0);
  assign o_rd_copy_unc = ((word_unc & word_copy) != '0);

  always_comb begin
    o_rd_corr_words = '0;
    o_rd_unc_words  = '0;
    for (int unsigned word = 0; word < WORDS; word++) begin
      o_rd_corr_words = o_rd_corr_words + WORD_CNT_W'(word_corr[word]);
      o_rd_unc_words  = o_rd_unc_words + WORD_CNT_W'(word_unc[word]);
    end
  end

  // Syndrome of the first bad word, uncorrectable ones first
  always_comb begin
    logic [WORDS-1:0] bad;
    bad = (word_unc != '0) ? word_unc : word_corr;
    o_rd_info = '0;
    for (int unsigned word = WORDS; word > 0; word--) begin
      if (bad[word-1]) begin
        o_rd_info = {1'(BANK), 2'(word - 1), 5'd0, i_syndrome[word-1]};
      end
    end
  end

  // Merge into R2
  always_ff @(posedge i_clk) begin
    r2_slot_r <= rd_slot_r;
    for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
      r2_data_r[byte_index*8+:8] <= merge_eff_r[byte_index] ?
          merge_data_r[byte_index*8+:8] : i_rdata[byte_index*8+:8];
    end
  end

  assign o_r2_valid = r2_valid_r;
  assign o_r2_slot  = r2_slot_r;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pop_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_pop));
  a_pop_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pop & ~i_head_valid) == '0);
  a_amo_overwrites_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_go && x_r.amo && x_r.en && !x_stale |-> x_old == '1);
  a_old_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r && !x_stale |-> x_old_r == i_valid[x_r.slot]);
  a_copy_old_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r && !x_stale |-> x_copy_old_r == i_copy[x_r.slot]);
  // A copy beat comes once per beat, from the slot's one stash read
  a_copy_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r && !x_stale && x_copy_r |-> !x_copy_old_r);
  a_copy_from_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r && x_copy_r |-> x_from_memory_r && !x_r.amo);
  a_onehot_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r |-> x_onehot_r == (TRACKERS'(1'b1) << x_r.slot));
  a_gen_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r |-> x_gen_off_r == (x_r.gen != i_gen[x_r.slot]));
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_io_take && i_amo_take) && !(i_send_take && i_lw_take) && !(i_lw_take && o_port_used));
  a_send_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_send_take |-> i_send_read && !o_port_used && !i_lw_take && (o_raddr == i_send_slot));
  a_merge_not_overlapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_x_claim |-> !(rd_merge && (rd_slot_r == x_r.slot)));
  a_write_port_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(r2_valid_r && x_go && x_direct));
`endif

endmodule
