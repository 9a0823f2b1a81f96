// Line data buffer, one slot per tracker. Each beat of a slot sits in its
// own 1R1W bank as four SECDED words, with a byte-valid mask and a poison
// bit per beat in flops. Writers (memory, DATA in, the I/O port and the
// atomic unit) queue per source; each bank takes one write a cycle, writes
// an empty beat directly and merges into a partly valid one by reading,
// correcting and rewriting it. Send and memory-write jobs armed by D3 read
// the banks when their condition holds, and memory data for an armed send
// cuts through to DATA out as it is written.
module pvh_data
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS   = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot cleared when its tracker is allocated
    input logic i_alloc_valid,
    input trk_t i_alloc_trk,

    // D3 decision: send and write jobs. Each unit reads only its own fields
    // of the broadcast decision.
    // verilator lint_off UNUSEDSIGNAL
    input act_t i_act,
    // verilator lint_on UNUSEDSIGNAL

    // Memory read data
    input logic     i_lr_valid,
    input rd_beat_t i_lr,

    // DATA in, credit-checked, write-back and owner data only
    input logic                    i_dat_in_valid,
    // verilator lint_off UNUSEDSIGNAL
    input dat_msg_t                i_dat_in,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [TRACKERS-1:0] i_dat_expect,

    // I/O write data into a slot
    input logic  i_io_wr_valid,
    input trk_t  i_io_wr_trk,
    input logic  i_io_wr_beat,
    input beat_t i_io_wr_data,
    input strb_t i_io_wr_strb,
    input logic  i_io_wr_last,

    // I/O read of a slot, data one cycle after the accepted request
    input  logic  i_io_rd_valid,
    output logic  o_io_rd_ready,
    input  trk_t  i_io_rd_trk,
    input  logic  i_io_rd_beat,
    output logic  o_io_rd_data_valid,
    output beat_t o_io_rd_data,
    output logic  o_io_rd_poison,

    // Atomic: slot read, result write and result message
    input  logic              i_amo_rd_valid,
    output logic              o_amo_rd_ready,
    input  trk_t              i_amo_rd_trk,
    input  logic              i_amo_rd_beat,
    output logic              o_amo_rd_data_valid,
    output beat_t             o_amo_rd_data,
    output logic              o_amo_rd_poison,
    input  logic              i_amo_wr_valid,
    input  trk_t              i_amo_wr_trk,
    input  dword_idx_t        i_amo_wr_dword,
    input  logic              i_amo_wr_en,          // 0: poisoned, slot left as it is
    input  logic       [63:0] i_amo_wr_data,
    input  logic              i_amo_res_valid,
    output logic              o_amo_res_ready,
    input  dat_msg_t          i_amo_res,

    // Line writes to the memory master
    output logic     o_lw_valid,
    input  logic     i_lw_ready,
    output line_wr_t o_lw,

    // DATA out
    output logic                  o_dat_out_valid,
    input  logic                  i_dat_out_ready,
    output dat_msg_t              o_dat_out,
    input  logic     [AGENTS-1:0] i_dat_out_crd,

    // Per-tracker events
    output logic [TRACKERS-1:0] o_evt_full,
    output logic [TRACKERS-1:0] o_evt_wr,

    output err_evt_t o_err,

    output err_cnt_t o_err_cnt
);

  localparam int unsigned SLOT_W = $clog2(TRACKERS);
  localparam int unsigned WORD_W = 64;
  localparam int unsigned CHK_W = 8;
  localparam int unsigned WORDS = BEAT_W / WORD_W;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [OUT_CRD_W-1:0] CRD_MAX = '1;

  // Write sources, in bank arbitration order
  localparam int unsigned SRCS = 4;
  localparam int unsigned SRC_LR = 0;  // then DATA in, I/O and atomic
  localparam int unsigned QUEUES = 6;  // memory and DATA in per bank, I/O, atomic

  // Error sources, in reporting order
  localparam int unsigned ERR_INS = 4;
  localparam int unsigned EIN_FATAL = 0;
  localparam int unsigned EIN_BANK0 = 1;
  localparam int unsigned EIN_PROTO = 3;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [AGENTS-1:0] agents_t;
  typedef logic [OUT_CRD_W-1:0] crd_t;
  typedef logic [LINE_BYTES-1:0] mask_t;

  typedef struct packed {
    slot_t slot;
    logic gen;
    logic beat;
    logic poison;
    logic last;  // I/O data complete after this beat
    logic amo;  // atomic result: overwrite whether valid or not
    logic en;  // atomic: 0 leaves the slot as it is
    strb_t strb;
    beat_t data;
  } wr_t;

  typedef enum logic [2:0] {
    RD_NONE = 3'd0,
    RD_RMW  = 3'd1,
    RD_SEND = 3'd2,
    RD_LW   = 3'd3,
    RD_IO   = 3'd4,
    RD_AMO  = 3'd5
  } rd_kind_e;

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

  // ---------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------
  mask_t      [TRACKERS-1:0]            valid_r;
  logic       [TRACKERS-1:0][BEATS-1:0] poison_r;
  logic       [TRACKERS-1:0]            io_loaded_r;
  logic       [TRACKERS-1:0]            alu_done_r;
  logic       [TRACKERS-1:0]            full_seen_r;
  logic       [TRACKERS-1:0]            gen_r;  // flips at allocation
  line_addr_t [TRACKERS-1:0]            addr_r;

  logic       [TRACKERS-1:0]            send_pend_r;
  logic       [TRACKERS-1:0]            send_next_r;  // beat to send next
  send_t      [TRACKERS-1:0]            send_r;
  wr_cond_e   [TRACKERS-1:0]            wr_cond_r;

  logic       [TRACKERS-1:0]            inflight;
  logic       [TRACKERS-1:0]            full_now;

  slot_t                                alloc_slot;
  slot_t                                act_slot;

  assign alloc_slot = i_alloc_trk[SLOT_W-1:0];
  assign act_slot   = i_act.trk[SLOT_W-1:0];

  // ---------------------------------------------------------------------
  // DATA out credits
  // ---------------------------------------------------------------------
  crd_t       [AGENTS-1:0] crd_r;
  agents_t                 has_crd;
  agent_vec_t              has_crd_all;
  agents_t                 crd_take;

  always_comb begin
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      has_crd[agent] = (crd_r[agent] != '0);
    end
  end

  assign has_crd_all = agent_vec_t'(has_crd);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crd_r <= '0;
    end else begin
      for (int unsigned agent = 0; agent < AGENTS; agent++) begin
        crd_r[agent] <= crd_r[agent] + crd_t'(i_dat_out_crd[agent]) - crd_t'(crd_take[agent]);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Write sources
  // ---------------------------------------------------------------------
  logic  [ BEATS-1:0][SRCS-1:0] head_valid;
  wr_t   [ BEATS-1:0][SRCS-1:0] head;
  logic  [ BEATS-1:0][SRCS-1:0] pop;
  logic  [ BEATS-1:0][SRCS-1:0] urgent;  // queue nearly full, served first
  logic  [QUEUES-1:0]           overflow;
  slot_t [ BEATS-1:0][SRCS-1:0] head_slot;
  logic  [ BEATS-1:0][SRCS-1:0] head_gen;
  logic  [ BEATS-1:0][SRCS-1:0] head_poison;
  logic  [ BEATS-1:0][SRCS-1:0] head_last;
  logic  [ BEATS-1:0][SRCS-1:0] head_amo;
  logic  [ BEATS-1:0][SRCS-1:0] head_en;
  strb_t [ BEATS-1:0][SRCS-1:0] head_strb;
  beat_t [ BEATS-1:0][SRCS-1:0] head_data;
  slot_t                        dat_slot;
  logic                         dat_ok;
  logic                         dat_bad;

  // Only write-back data for a tracker that expects it
  assign dat_slot = i_dat_in.trk[SLOT_W-1:0];
  assign dat_ok = (i_dat_in.op == DAT_WB_DATA) && (32'(i_dat_in.trk) < TRACKERS) &&
      i_dat_expect[dat_slot];
  assign dat_bad = i_rst_n && i_dat_in_valid && !dat_ok;

  pvh_data_in #(
      .TRACKERS(TRACKERS)
  ) u_in (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_gen       (gen_r),
      .i_lr_valid  (i_lr_valid),
      .i_lr_slot   (i_lr.idx[SLOT_W-1:0]),
      .i_lr_beat   (i_lr.beat),
      .i_lr_poison (i_lr.poison),
      .i_lr_data   (i_lr.data),
      .i_dat_valid (i_dat_in_valid && dat_ok),
      .i_dat_slot  (dat_slot),
      .i_dat_beat  (i_dat_in.beat),
      .i_dat_poison(i_dat_in.poison),
      .i_dat_data  (i_dat_in.data),
      .i_io_valid  (i_io_wr_valid),
      .i_io_slot   (i_io_wr_trk[SLOT_W-1:0]),
      .i_io_beat   (i_io_wr_beat),
      .i_io_data   (i_io_wr_data),
      .i_io_strb   (i_io_wr_strb),
      .i_io_last   (i_io_wr_last),
      .i_amo_valid (i_amo_wr_valid),
      .i_amo_slot  (i_amo_wr_trk[SLOT_W-1:0]),
      .i_amo_dword (i_amo_wr_dword),
      .i_amo_en    (i_amo_wr_en),
      .i_amo_data  (i_amo_wr_data),
      .o_valid     (head_valid),
      .o_urgent    (urgent),
      .o_slot      (head_slot),
      .o_gen       (head_gen),
      .o_poison    (head_poison),
      .o_last      (head_last),
      .o_amo       (head_amo),
      .o_en        (head_en),
      .o_strb      (head_strb),
      .o_data      (head_data),
      .i_pop       (pop),
      .o_overflow  (overflow)
  );

  always_comb begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      for (int unsigned src = 0; src < SRCS; src++) begin
        head[bank][src] = '{
            slot: head_slot[bank][src],
            gen: head_gen[bank][src],
            beat: 1'(bank),
            poison: head_poison[bank][src],
            last: head_last[bank][src],
            amo: head_amo[bank][src],
            en: head_en[bank][src],
            strb: head_strb[bank][src],
            data: head_data[bank][src]
        };
      end
    end
  end

  // ---------------------------------------------------------------------
  // Bank pipelines
  //   select: one write a bank; an empty beat is written at once, a partly
  //           valid one is read
  //   R1:     RAM data corrected; merged for a write, handed out for a read
  //   R2:     merged beat written
  // ---------------------------------------------------------------------
  logic     [BEATS-1:0]                   sel_any;
  logic     [BEATS-1:0][$clog2(SRCS)-1:0] sel_src;
  wr_t      [BEATS-1:0]                   sel_wr;
  strb_t    [BEATS-1:0]                   sel_old;
  strb_t    [BEATS-1:0]                   sel_eff;
  logic     [BEATS-1:0]                   sel_stale;
  logic     [BEATS-1:0]                   sel_nop;
  logic     [BEATS-1:0]                   sel_rmw;
  logic     [BEATS-1:0]                   sel_direct;
  logic     [BEATS-1:0]                   sel_go;
  logic     [BEATS-1:0]                   cut_go;

  // Read port users
  logic     [BEATS-1:0]                   io_take;
  logic     [BEATS-1:0]                   amo_take;
  logic     [BEATS-1:0]                   port_used;
  logic                                   lw_take;
  logic                                   send_issue;
  logic                                   send_beat;
  slot_t                                  send_slot;
  slot_t                                  lw_slot;

  // Read stage
  rd_kind_e [BEATS-1:0]                   rd_kind_r;
  slot_t    [BEATS-1:0]                   rd_slot_r;
  beat_t    [BEATS-1:0]                   rmw_data_r;
  strb_t    [BEATS-1:0]                   rmw_eff_r;
  logic     [BEATS-1:0]                   dw_valid_r;
  slot_t    [BEATS-1:0]                   dw_slot_r;
  strb_t    [BEATS-1:0]                   dw_eff_r;

  // Write stage
  logic     [BEATS-1:0]                   r2_valid_r;
  slot_t    [BEATS-1:0]                   r2_slot_r;
  beat_t    [BEATS-1:0]                   r2_data_r;

  // Decoded read data
  beat_t    [BEATS-1:0]                   dec_data;
  strb_t    [BEATS-1:0]                   rd_live;
  logic     [BEATS-1:0]                   rd_corr;
  logic     [BEATS-1:0]                   rd_unc;
  logic     [BEATS-1:0]                   rd_poison;
  logic     [BEATS-1:0][            15:0] rd_info;

  function automatic logic slot_busy(logic rmw_r1, slot_t r1_slot, logic rmw_r2, slot_t r2_slot,
                                     slot_t slot);
    return (rmw_r1 && (r1_slot == slot)) || (rmw_r2 && (r2_slot == slot));
  endfunction

  for (genvar bank = 0; bank < BEATS; bank++) begin : g_bank
    localparam int unsigned LO = bank * STRB_W;

    localparam logic BANK = (bank != 0);

    logic [SRCS-1:0] cand;
    logic [SRCS-1:0] cand_urgent;
    logic [SRCS-1:0] cand_pick;
    logic [SRCS-1:0] grant;
    logic [$clog2(SRCS)-1:0] pick;
    logic rmw_r1;
    slot_t raddr;
    logic re;
    logic we;
    slot_t waddr;
    beat_t wbeat;
    logic [WORDS-1:0] word_corr;
    logic [WORDS-1:0] word_unc;
    logic [WORDS-1:0][CHK_W-1:0] word_syn;
    logic [WORDS-1:0] word_live;
    strb_t claim;

    assign rmw_r1 = (rd_kind_r[bank] == RD_RMW);

    // Select
    always_comb begin
      for (int unsigned src = 0; src < SRCS; src++) begin
        cand[src] = head_valid[bank][src] && !slot_busy(rmw_r1, rd_slot_r[bank], r2_valid_r[bank],
                                                        r2_slot_r[bank], head[bank][src].slot);
      end
    end

    // Nearly full queues first, then memory data, which may cut through
    assign cand_urgent = cand & urgent[bank];
    assign cand_pick = (cand_urgent != '0) ? cand_urgent : cand[SRC_LR] ? SRCS'(1 << SRC_LR) : cand;

    pvh_arb_rr #(
        .N(SRCS)
    ) u_src_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (cand_pick),
        .i_advance(sel_go[bank]),
        .o_grant  (grant),
        .o_index  (pick),
        .o_valid  (sel_any[bank])
    );

    assign sel_src[bank] = pick;

    always_comb begin
      sel_wr[bank] = '0;
      for (int unsigned src = 0; src < SRCS; src++) begin
        sel_wr[bank] = sel_wr[bank] | (head[bank][src] & wr_t'({$bits(wr_t) {grant[src]}}));
      end
    end

    assign sel_old[bank] = valid_r[sel_wr[bank].slot][LO+:STRB_W];
    assign sel_eff[bank] = sel_wr[bank].amo ? sel_wr[bank].strb :
        (sel_wr[bank].strb & ~sel_old[bank]);
    // A beat queued for a tracker that has since been freed is dropped, and
    // so is one for a slot being cleared now
    assign sel_stale[bank] = (sel_wr[bank].gen != gen_r[sel_wr[bank].slot]) ||
        (i_alloc_valid && (alloc_slot == sel_wr[bank].slot));
    assign sel_nop[bank] = sel_stale[bank] || (sel_eff[bank] == '0) ||
        (sel_wr[bank].amo && !sel_wr[bank].en);
    assign sel_rmw[bank] = !sel_nop[bank] && ((sel_old[bank] & ~sel_eff[bank]) != '0);
    assign sel_direct[bank] = !sel_nop[bank] && !sel_rmw[bank];

    // A merge write in R2 owns the write port; a merge read yields the
    // read port to the I/O and atomic reads
    assign sel_go[bank] = sel_any[bank] && (sel_nop[bank] ||
        (sel_direct[bank] && !r2_valid_r[bank]) ||
        (sel_rmw[bank] && !io_take[bank] && !amo_take[bank]));

    // Read port
    assign port_used[bank] = io_take[bank] || amo_take[bank] || (sel_go[bank] && sel_rmw[bank]);

    always_comb begin
      raddr = sel_wr[bank].slot;
      if (io_take[bank]) begin
        raddr = i_io_rd_trk[SLOT_W-1:0];
      end else if (amo_take[bank]) begin
        raddr = i_amo_rd_trk[SLOT_W-1:0];
      end else if (sel_go[bank] && sel_rmw[bank]) begin
        raddr = sel_wr[bank].slot;
      end else if (lw_take) begin
        raddr = lw_slot;
      end else if (send_issue) begin
        raddr = send_slot;
      end
    end

    assign re = port_used[bank] || lw_take || (send_issue && (send_beat == BANK));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_kind_r[bank]  <= RD_NONE;
        dw_valid_r[bank] <= 1'b0;
        r2_valid_r[bank] <= 1'b0;
      end else begin
        if (io_take[bank]) begin
          rd_kind_r[bank] <= RD_IO;
        end else if (amo_take[bank]) begin
          rd_kind_r[bank] <= RD_AMO;
        end else if (sel_go[bank] && sel_rmw[bank]) begin
          rd_kind_r[bank] <= RD_RMW;
        end else if (lw_take) begin
          rd_kind_r[bank] <= RD_LW;
        end else if (send_issue && (send_beat == BANK)) begin
          rd_kind_r[bank] <= RD_SEND;
        end else begin
          rd_kind_r[bank] <= RD_NONE;
        end
        dw_valid_r[bank] <= sel_go[bank] && sel_direct[bank];
        r2_valid_r[bank] <= rmw_r1;
      end
    end

    always_ff @(posedge i_clk) begin
      rd_slot_r[bank]  <= raddr;
      rmw_data_r[bank] <= sel_wr[bank].data;
      rmw_eff_r[bank]  <= sel_eff[bank];
      dw_slot_r[bank]  <= sel_wr[bank].slot;
      dw_eff_r[bank]   <= sel_eff[bank];
    end

    // Write port: the merge in R2 first, else a direct write
    assign we = r2_valid_r[bank] || (sel_go[bank] && sel_direct[bank]);
    assign waddr = r2_valid_r[bank] ? r2_slot_r[bank] : sel_wr[bank].slot;
    assign wbeat = r2_valid_r[bank] ? r2_data_r[bank] : sel_wr[bank].data;

    pvh_data_bank #(
        .TRACKERS(TRACKERS)
    ) u_bank (
        .i_clk          (i_clk),
        .i_re           (re),
        .i_raddr        (raddr),
        .i_we           (we),
        .i_waddr        (waddr),
        .i_wdata        (wbeat),
        .o_rdata        (dec_data[bank]),
        .o_corrected    (word_corr),
        .o_uncorrectable(word_unc),
        .o_syndrome     (word_syn)
    );

    // R1: judge only words that hold valid bytes. Bytes that a write
    // claimed in the read cycle were not in the RAM yet.
    for (genvar word = 0; word < WORDS; word++) begin : g_live
      assign word_live[word] = (rd_live[bank][word*WORD_BYTES+:WORD_BYTES] != '0);
    end

    always_comb begin
      claim = '0;
      if (rmw_r1) begin
        claim = rmw_eff_r[bank];
      end
      if (dw_valid_r[bank] && (dw_slot_r[bank] == rd_slot_r[bank])) begin
        claim = claim | dw_eff_r[bank];
      end
    end

    assign rd_live[bank] = valid_r[rd_slot_r[bank]][LO+:STRB_W] & ~claim;
    assign rd_corr[bank] = (rd_kind_r[bank] != RD_NONE) && ((word_corr & word_live) != '0);
    assign rd_unc[bank] = (rd_kind_r[bank] != RD_NONE) && ((word_unc & word_live) != '0);
    assign rd_poison[bank] = poison_r[rd_slot_r[bank]][bank] || rd_unc[bank];

    // Syndrome of the first bad word, uncorrectable ones first
    always_comb begin
      logic [WORDS-1:0] bad;
      bad = ((word_unc & word_live) != '0) ? (word_unc & word_live) : (word_corr & word_live);
      rd_info[bank] = '0;
      for (int unsigned word = WORDS; word > 0; word--) begin
        if (bad[word-1]) begin
          rd_info[bank] = {1'(bank), 2'(word - 1), 5'd0, word_syn[word-1]};
        end
      end
    end

    // Merge into R2
    always_ff @(posedge i_clk) begin
      r2_slot_r[bank] <= rd_slot_r[bank];
      for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
        r2_data_r[bank][byte_index*8+:8] <= rmw_eff_r[bank][byte_index] ?
            rmw_data_r[bank][byte_index*8+:8] : dec_data[bank][byte_index*8+:8];
      end
    end
  end

  // One source pops per bank
  always_comb begin
    pop = '0;
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      if (sel_go[bank]) begin
        pop[bank][sel_src[bank]] = 1'b1;
      end
    end
  end

  always_comb begin
    inflight = '0;
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      if (rd_kind_r[bank] == RD_RMW) begin
        inflight[rd_slot_r[bank]] = 1'b1;
      end
      if (r2_valid_r[bank]) begin
        inflight[r2_slot_r[bank]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // I/O and atomic reads, ahead of every other read
  // ---------------------------------------------------------------------
  slot_t io_slot;
  slot_t amo_slot;
  logic  io_busy;
  logic  amo_busy;
  logic  io_ret_r;
  logic  io_bank_r;
  logic  amo_ret_r;
  logic  amo_bank_r;

  assign io_slot = i_io_rd_trk[SLOT_W-1:0];
  assign amo_slot = i_amo_rd_trk[SLOT_W-1:0];
  assign io_busy = i_io_rd_beat ? slot_busy(
      (rd_kind_r[1] == RD_RMW), rd_slot_r[1], r2_valid_r[1], r2_slot_r[1], io_slot
  ) : slot_busy(
      (rd_kind_r[0] == RD_RMW), rd_slot_r[0], r2_valid_r[0], r2_slot_r[0], io_slot
  );
  assign amo_busy = i_amo_rd_beat ? slot_busy(
      (rd_kind_r[1] == RD_RMW), rd_slot_r[1], r2_valid_r[1], r2_slot_r[1], amo_slot
  ) : slot_busy(
      (rd_kind_r[0] == RD_RMW), rd_slot_r[0], r2_valid_r[0], r2_slot_r[0], amo_slot
  );

  assign o_io_rd_ready = i_rst_n && !io_busy;
  assign o_amo_rd_ready = i_rst_n && !amo_busy &&
      !(i_io_rd_valid && o_io_rd_ready && (i_io_rd_beat == i_amo_rd_beat));

  always_comb begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      io_take[bank]  = i_io_rd_valid && o_io_rd_ready && (i_io_rd_beat == 1'(bank));
      amo_take[bank] = i_amo_rd_valid && o_amo_rd_ready && (i_amo_rd_beat == 1'(bank));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      io_ret_r  <= 1'b0;
      amo_ret_r <= 1'b0;
    end else begin
      io_ret_r  <= i_io_rd_valid && o_io_rd_ready;
      amo_ret_r <= i_amo_rd_valid && o_amo_rd_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    io_bank_r  <= i_io_rd_beat;
    amo_bank_r <= i_amo_rd_beat;
  end

  assign o_io_rd_data_valid = io_ret_r;
  assign o_io_rd_data = dec_data[io_bank_r];
  assign o_io_rd_poison = rd_poison[io_bank_r];
  assign o_amo_rd_data_valid = amo_ret_r;
  assign o_amo_rd_data = dec_data[amo_bank_r];
  assign o_amo_rd_poison = rd_poison[amo_bank_r];

  // ---------------------------------------------------------------------
  // Send jobs and DATA out
  // ---------------------------------------------------------------------
  logic     [ TRACKERS-1:0] send_ready;
  logic     [ TRACKERS-1:0] send_grant;
  slot_t                    send_pick;
  logic                     send_any;
  logic                     send_can;
  agent_t                   send_dst;
  logic                     send_ret_r;
  logic                     send_ret_bank_r;
  send_t                    send_ret_info_r;
  slot_t                    cut_slot;
  logic                     cut_bank;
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

  always_comb begin
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      full_now[slot]   = (valid_r[slot] == '1) && !inflight[slot];
      send_ready[slot] = send_pend_r[slot] && full_now[slot] && has_crd_all[send_r[slot].dst];
    end
  end

  pvh_arb_rr #(
      .N(TRACKERS)
  ) u_send_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (send_ready),
      .i_advance(send_issue),
      .o_grant  (send_grant),
      .o_index  (send_pick),
      .o_valid  (send_any)
  );

  always_comb begin
    send_dst = '0;
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      send_dst = send_dst | (send_r[slot].dst & {AGENT_W{send_grant[slot]}});
    end
  end

  assign send_slot = send_pick;
  assign send_beat = send_next_r[send_pick];

  // Memory data cuts through when its beat is the next one to send and
  // nothing else was in the beat, one beat a cycle
  always_comb begin
    cut_go   = '0;
    cut_slot = sel_wr[0].slot;
    cut_bank = 1'b0;
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      cut_go[bank] = i_rst_n && sel_go[bank] && (32'(sel_src[bank]) == SRC_LR) &&
          (sel_eff[bank] == '1) && send_pend_r[sel_wr[bank].slot] &&
          (send_next_r[sel_wr[bank].slot] == 1'(bank)) &&
          has_crd_all[send_r[sel_wr[bank].slot].dst] && !send_ret_r &&
          (out_count < OUT_CNT_W'(OUT_DEPTH)) && (cut_go == '0);
      if (cut_go[bank]) begin
        cut_slot = sel_wr[bank].slot;
        cut_bank = 1'(bank);
      end
    end
  end

  // One credit a cycle: a cut-through first, then sends and atomic results
  // in turn
  assign send_can = i_rst_n && send_any && !port_used[send_beat] && !lw_take && (cut_go == '0) &&
      ((out_count + OUT_CNT_W'(send_ret_r)) < OUT_CNT_W'(OUT_DEPTH));
  assign amo_room = i_rst_n && has_crd_all[i_amo_res.dst] && !send_ret_r && (cut_go == '0) &&
      (out_count < OUT_CNT_W'(OUT_DEPTH));
  assign o_amo_res_ready = amo_room && (!send_can || amo_turn_r);
  assign amo_go = i_amo_res_valid && o_amo_res_ready;
  assign send_issue = send_can && !amo_go;

  always_comb begin
    crd_take = '0;
    if (cut_go != '0) begin
      crd_take = agent_bit(send_r[cut_slot].dst);
    end else if (send_issue) begin
      crd_take = agent_bit(send_dst);
    end else if (amo_go) begin
      crd_take = agent_bit(i_amo_res.dst);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_ret_r <= 1'b0;
      amo_turn_r <= 1'b0;
    end else begin
      send_ret_r <= send_issue;
      if (send_can && amo_room && i_amo_res_valid) begin
        amo_turn_r <= !amo_turn_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    send_ret_bank_r <= send_beat;
    send_ret_info_r <= send_r[send_pick];
  end

  always_comb begin
    out_msg = '0;
    if (send_ret_r) begin
      out_msg.op     = send_ret_info_r.op;
      out_msg.dst    = send_ret_info_r.dst;
      out_msg.txn    = send_ret_info_r.txn;
      out_msg.trk    = trk_t'(rd_slot_r[send_ret_bank_r]);
      out_msg.acks   = send_ret_info_r.acks;
      out_msg.beat   = send_ret_bank_r;
      out_msg.poison = rd_poison[send_ret_bank_r];
      out_msg.data   = dec_data[send_ret_bank_r];
    end else if (cut_go != '0) begin
      out_msg.op     = send_r[cut_slot].op;
      out_msg.dst    = send_r[cut_slot].dst;
      out_msg.txn    = send_r[cut_slot].txn;
      out_msg.trk    = trk_t'(cut_slot);
      out_msg.acks   = send_r[cut_slot].acks;
      out_msg.beat   = cut_bank;
      out_msg.poison = sel_wr[cut_bank].poison || poison_r[cut_slot][cut_bank];
      out_msg.data   = sel_wr[cut_bank].data;
    end else begin
      out_msg = i_amo_res;
    end
  end

  assign out_push = send_ret_r || (cut_go != '0) || amo_go;
  assign out_pop  = o_dat_out_valid && i_dat_out_ready;

  pvh_fifo #(
      .WIDTH($bits(dat_msg_t)),
      .DEPTH(OUT_DEPTH)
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
  // Memory write jobs
  // ---------------------------------------------------------------------
  logic     [TRACKERS-1:0] lw_ready;
  logic     [TRACKERS-1:0] skip_ready;
  logic     [TRACKERS-1:0] skip_pick;
  logic                    skip_any;
  slot_t                   skip_slot;
  logic     [TRACKERS-1:0] alu_skip_r;
  logic     [TRACKERS-1:0] lw_grant;
  logic                    lw_any;
  logic                    lw_ret_r;
  logic                    lw_valid_r;
  line_wr_t                lw_r;
  logic                    lw_done;

  always_comb begin
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      case (wr_cond_r[slot])
        WR_NONE: lw_ready[slot] = 1'b0;
        WR_FULL: lw_ready[slot] = (valid_r[slot] == '1);
        WR_IO:   lw_ready[slot] = io_loaded_r[slot];
        WR_ALU:  lw_ready[slot] = alu_done_r[slot] && !alu_skip_r[slot];
        default: lw_ready[slot] = 1'b0;
      endcase
      lw_ready[slot] = lw_ready[slot] && !inflight[slot];
      skip_ready[slot] = (wr_cond_r[slot] == WR_ALU) && alu_done_r[slot] && alu_skip_r[slot] &&
          !inflight[slot];
    end
  end

  // A poisoned atomic leaves the line as it is in memory, so its write job
  // ends without a write
  assign skip_pick = TRACKERS'(lowest_onehot(PICK_W'(skip_ready)));
  assign skip_any  = (skip_ready != '0);

  always_comb begin
    skip_slot = '0;
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      if (skip_pick[slot]) begin
        skip_slot = slot_t'(slot);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alu_skip_r <= '0;
    end else begin
      if (i_amo_wr_valid && !i_amo_wr_en) begin
        alu_skip_r[i_amo_wr_trk[SLOT_W-1:0]] <= 1'b1;
      end
      if (i_alloc_valid) begin
        alu_skip_r[alloc_slot] <= 1'b0;
      end
    end
  end

  pvh_arb_rr #(
      .N(TRACKERS)
  ) u_lw_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (lw_ready),
      .i_advance(lw_take),
      .o_grant  (lw_grant),
      .o_index  (lw_slot),
      .o_valid  (lw_any)
  );

  // Both banks in one cycle, into a free output register
  assign lw_take = i_rst_n && lw_any && !port_used[0] && !port_used[1] && !lw_ret_r &&
      (!lw_valid_r || i_lw_ready);
  assign lw_done = lw_valid_r && i_lw_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lw_ret_r   <= 1'b0;
      lw_valid_r <= 1'b0;
    end else begin
      lw_ret_r <= lw_take;
      if (lw_ret_r) begin
        lw_valid_r <= 1'b1;
      end else if (lw_done) begin
        lw_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lw_ret_r) begin
      lw_r.trk    <= trk_t'(rd_slot_r[0]);
      lw_r.addr   <= line_byte_addr(addr_r[rd_slot_r[0]]);
      lw_r.strb   <= {rd_live[1], rd_live[0]};
      lw_r.poison <= rd_poison;
      lw_r.data   <= {dec_data[1], dec_data[0]};
    end
  end

  assign o_lw_valid = lw_valid_r;
  assign o_lw = lw_r;

  // ---------------------------------------------------------------------
  // Slot state updates
  // ---------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      poison_r    <= '0;
      io_loaded_r <= '0;
      alu_done_r  <= '0;
      full_seen_r <= '0;
      gen_r       <= '0;
      send_pend_r <= '0;
      send_next_r <= '0;
      for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
        wr_cond_r[slot] <= WR_NONE;
      end
    end else begin
      full_seen_r <= full_seen_r | full_now;

      // Writes claim their bytes when selected
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        if (sel_go[bank] && !sel_nop[bank]) begin
          valid_r[sel_wr[bank].slot][bank*STRB_W+:STRB_W] <=
              valid_r[sel_wr[bank].slot][bank*STRB_W+:STRB_W] | sel_eff[bank];
          if (sel_wr[bank].poison) begin
            poison_r[sel_wr[bank].slot][bank] <= 1'b1;
          end
        end
        if (sel_go[bank] && !sel_stale[bank] && sel_wr[bank].last) begin
          io_loaded_r[sel_wr[bank].slot] <= 1'b1;
        end
        if (sel_go[bank] && !sel_stale[bank] && sel_wr[bank].amo) begin
          alu_done_r[sel_wr[bank].slot] <= 1'b1;
        end
        if (rd_unc[bank]) begin
          poison_r[rd_slot_r[bank]][bank] <= 1'b1;
        end
      end

      // Jobs
      if (send_issue) begin
        send_next_r[send_pick] <= 1'b1;
        if (send_beat) begin
          send_pend_r[send_pick] <= 1'b0;
        end
      end
      if (cut_go != '0) begin
        send_next_r[cut_slot] <= 1'b1;
        if (cut_bank) begin
          send_pend_r[cut_slot] <= 1'b0;
        end
      end
      if (lw_take) begin
        wr_cond_r[lw_slot] <= WR_NONE;
      end
      if (skip_any) begin
        wr_cond_r[skip_slot] <= WR_NONE;
      end
      if (i_act.valid && i_act.send_valid) begin
        send_pend_r[act_slot] <= 1'b1;
        send_next_r[act_slot] <= 1'b0;
      end
      if (i_act.valid && (i_act.wr_cond != WR_NONE)) begin
        wr_cond_r[act_slot] <= i_act.wr_cond;
      end

      // A new tracker starts with an empty slot
      if (i_alloc_valid) begin
        valid_r[alloc_slot]     <= '0;
        poison_r[alloc_slot]    <= '0;
        io_loaded_r[alloc_slot] <= 1'b0;
        alu_done_r[alloc_slot]  <= 1'b0;
        full_seen_r[alloc_slot] <= 1'b0;
        gen_r[alloc_slot]       <= !gen_r[alloc_slot];
        send_pend_r[alloc_slot] <= 1'b0;
        wr_cond_r[alloc_slot]   <= WR_NONE;
      end
    end
  end

  // Job fields hold no control state
  always_ff @(posedge i_clk) begin
    if (i_act.valid) begin
      addr_r[act_slot] <= i_act.addr;
    end
    if (i_act.valid && i_act.send_valid) begin
      send_r[act_slot] <= '{
          op: i_act.send_op,
          dst: i_act.src,
          txn: i_act.txn,
          acks: i_act.send_acks
      };
    end
  end

  // ---------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------
  logic [TRACKERS-1:0] evt_full_r;
  logic [TRACKERS-1:0] evt_wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_full_r <= '0;
      evt_wr_r   <= '0;
    end else begin
      evt_full_r <= full_now & ~full_seen_r & ~(i_alloc_valid ? (TRACKERS'(1) << alloc_slot) : '0);
      evt_wr_r   <= '0;
      if (lw_done) begin
        evt_wr_r[lw_r.trk[SLOT_W-1:0]] <= 1'b1;
      end
      if (skip_any) begin
        evt_wr_r[skip_slot] <= 1'b1;
      end
    end
  end

  assign o_evt_full = evt_full_r;
  assign o_evt_wr   = evt_wr_r;

  // ---------------------------------------------------------------------
  // Errors: each source holds one event until the output takes it
  // ---------------------------------------------------------------------
  err_evt_t [ERR_INS-1:0] err_new;
  err_evt_t [ERR_INS-1:0] err_hold_r;
  err_evt_t               err_r;
  logic     [ERR_INS-1:0] err_pick;

  always_comb begin
    err_new = '0;
    err_new[EIN_FATAL].valid = (overflow != '0);
    err_new[EIN_FATAL].kind = ERR_FATAL;
    err_new[EIN_FATAL].info = 16'(overflow);
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      err_new[EIN_BANK0+bank].valid = rd_corr[bank] || rd_unc[bank];
      err_new[EIN_BANK0+bank].kind  = rd_unc[bank] ? ERR_UNCORR : ERR_CORRECTED;
      err_new[EIN_BANK0+bank].addr  = addr_r[rd_slot_r[bank]];
      err_new[EIN_BANK0+bank].info  = rd_info[bank];
    end
    err_new[EIN_PROTO].valid = dat_bad;
    err_new[EIN_PROTO].kind = ERR_PROTOCOL;
    err_new[EIN_PROTO].info = 16'({i_dat_in.op, i_dat_in.src, i_dat_in.trk});

    err_pick = '0;
    for (int unsigned src = ERR_INS; src > 0; src--) begin
      if (err_hold_r[src-1].valid) begin
        err_pick = '0;
        err_pick[src-1] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_hold_r  <= '0;
      err_r.valid <= 1'b0;
    end else begin
      err_r.valid <= (err_pick != '0);
      for (int unsigned src = 0; src < ERR_INS; src++) begin
        if (err_pick[src]) begin
          err_hold_r[src].valid <= 1'b0;
        end
        if (err_new[src].valid && (!err_hold_r[src].valid || err_pick[src])) begin
          err_hold_r[src] <= err_new[src];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned src = 0; src < ERR_INS; src++) begin
      if (err_pick[src]) begin
        err_r.kind <= err_hold_r[src].kind;
        err_r.addr <= err_hold_r[src].addr;
        err_r.info <= err_hold_r[src].info;
      end
    end
  end

  assign o_err = err_r;

  assign o_err_cnt = err_count_one(o_err.valid, o_err.kind);

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [TRACKERS-1:0] send_busy;
  logic [TRACKERS-1:0] wr_busy;

  always_comb begin
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      send_busy[slot] = send_pend_r[slot];
      wr_busy[slot]   = (wr_cond_r[slot] != WR_NONE);
    end
  end

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dat_out_valid && !i_dat_out_ready |=> o_dat_out_valid && $stable(
      o_dat_out
  ));
  a_lw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lw_valid && !i_lw_ready |=> o_lw_valid && $stable(
      o_lw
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
      {cut_go != '0, send_issue, amo_go}
  ));
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {send_ret_r, cut_go != '0, amo_go}
  ));
  a_queues_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow == '0);
  a_send_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act.valid && i_act.send_valid |-> !send_busy[act_slot]);
  a_wr_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act.valid && (i_act.wr_cond != WR_NONE) |-> !wr_busy[act_slot]);
  a_alloc_idle_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !inflight[alloc_slot]);
  a_trk_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lr_valid |-> 32'(i_lr.idx) < TRACKERS) and
      (i_alloc_valid |-> 32'(i_alloc_trk) < TRACKERS) and
      (i_io_wr_valid |-> 32'(i_io_wr_trk) < TRACKERS) and
      (i_io_rd_valid |-> 32'(i_io_rd_trk) < TRACKERS) and
      (i_amo_rd_valid |-> 32'(i_amo_rd_trk) < TRACKERS) and
      (i_amo_wr_valid |-> 32'(i_amo_wr_trk) < TRACKERS));
  a_amo_overwrites_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sel_go[0] && sel_wr[0].amo && sel_wr[0].en |-> sel_old[0] == '1) and
      (sel_go[1] && sel_wr[1].amo && sel_wr[1].en |-> sel_old[1] == '1));
  a_cut_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cut_go));
  a_send_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(send_grant));
  a_lw_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lw_grant));

  for (genvar agent = 0; agent < AGENTS; agent++) begin : g_crd_check
    a_crd_nonneg :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        crd_take[agent] |-> crd_r[agent] != '0);
    a_crd_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dat_out_crd[agent] && !crd_take[agent] |-> crd_r[agent] != CRD_MAX);
  end
`endif

endmodule
