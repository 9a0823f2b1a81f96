// Line data buffer, one slot per tracker. Each beat of a slot sits in its
// own 1R1W bank as four SECDED words, with a byte-valid mask and a poison
// bit per beat in flops. Writers queue per source, and each bank pipeline
// takes one write a cycle, writing an empty beat directly and merging into
// a partly valid one by reading, correcting and rewriting it. Send and
// memory-write jobs armed by D3 read the banks when their condition holds,
// and memory data for an armed send cuts through to DATA out as it is
// written. The memory read of a stashing partial write fills a copy that
// sets no valid byte, so the slot's memory write still sees only the I/O
// write's bytes, and its poison only cancels the stash. A line read ahead
// that its tracker's decision drops is cleared from the slot a cycle later.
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

    // Slot cut back to the I/O write's own bytes before the look-up that
    // follows a recovery
    input logic i_keep_valid,
    input trk_t i_keep_trk,

    // D3 decision: send and write jobs. Each unit reads only its own fields
    // of the broadcast decision.
    // verilator lint_off UNUSEDSIGNAL
    input act_t i_act,
    // verilator lint_on UNUSEDSIGNAL

    // Memory read data, and R held off while a memory queue may fill
    input  logic     i_lr_valid,
    input  rd_beat_t i_lr,
    output logic     o_lr_hold,

    // DATA in, credit-checked, write-back and owner data only. DATA in is
    // held off while a DATA in queue may fill.
    output logic                    o_dat_in_hold,
    input  logic                    i_dat_in_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  dat_msg_t                i_dat_in,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [TRACKERS-1:0] i_dat_expect,
    // The beat taken in the cycle before came with the clean reply that
    // ended its tracker's wait for data
    input  logic                    i_dat_drop,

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
    output logic [TRACKERS-1:0] o_evt_stash_cancel, // DATA_STASH found a poisoned beat

    output err_evt_t o_err,

    output err_cnt_t o_err_cnt
);

  localparam int unsigned SLOT_W = $clog2(TRACKERS);
  localparam int unsigned SRCS = 4;
  localparam int unsigned SRC_DAT = 1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [LINE_BYTES-1:0] mask_t;

  // Outcome of the atomic's write into the slot: the line goes to memory,
  // or the atomic was poisoned and memory already holds the line
  typedef enum logic [1:0] {
    ALU_WAIT    = 2'd0,
    ALU_WRITTEN = 2'd1,
    ALU_SKIP    = 2'd2
  } alu_e;

  // ---------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------
  mask_t      [TRACKERS-1:0]               valid_r;
  mask_t      [TRACKERS-1:0]               io_mask_r;  // bytes the I/O write claimed
  logic       [TRACKERS-1:0][   BEATS-1:0] poison_r;
  logic       [TRACKERS-1:0]               io_loaded_r;
  alu_e       [TRACKERS-1:0]               alu_r;
  logic       [TRACKERS-1:0]               mem_read_r;  // the line was read from memory
  logic       [TRACKERS-1:0]               full_seen_r;
  logic       [TRACKERS-1:0]               gen_r;  // flips at allocation
  logic       [TRACKERS-1:0]               gen_now;
  line_addr_t [TRACKERS-1:0]               addr_r;

  logic       [TRACKERS-1:0]               inflight;
  logic       [TRACKERS-1:0]               full_now;
  logic       [TRACKERS-1:0]               line_valid;
  logic       [TRACKERS-1:0]               alu_written;
  logic       [TRACKERS-1:0]               alu_skip;

  // Stash copy: the slot's memory read serves the copy alone, the beats it
  // has filled, and its poison or a bad copy word found by a read
  logic       [TRACKERS-1:0]               stash_rd_r;
  logic       [   BEATS-1:0][TRACKERS-1:0] copy_r;
  logic       [TRACKERS-1:0]               copy_poison_r;
  logic       [TRACKERS-1:0]               stash_full;

  // Beats with every byte valid, kept beside the byte masks
  logic       [   BEATS-1:0][TRACKERS-1:0] bank_full_r;

  // Slot state of the next cycle, for the memory write pick
  logic       [   BEATS-1:0][TRACKERS-1:0] bank_full_nxt;
  logic       [TRACKERS-1:0]               line_valid_nxt;
  logic       [TRACKERS-1:0]               io_loaded_nxt;
  alu_e       [TRACKERS-1:0]               alu_nxt;
  logic       [TRACKERS-1:0]               alu_written_nxt;
  logic       [TRACKERS-1:0]               inflight_nxt;

  slot_t                                   act_slot;

  assign act_slot = i_act.trk[SLOT_W-1:0];

  // Allocation is registered on entry, so a slot is cleared in the cycle
  // after its tracker is allocated. Writes that arrive in that cycle
  // already carry the new generation.
  logic  clear_valid_r;
  slot_t clear_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_valid_r <= 1'b0;
    end else begin
      clear_valid_r <= i_alloc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    clear_slot_r <= i_alloc_trk[SLOT_W-1:0];
  end

  // A look-up after a recovery keeps an I/O write's bytes, which the I/O
  // port sends only once. The recalled bytes merged below them are dropped,
  // so the write goes out with its own strobes, as from I. The write's
  // beats are all in by then and nothing else writes the slot.
  // The slot also comes as a one-hot register, so the next-cycle slot
  // state that the line writer's pick reads sees no slot decode.
  logic                keep_valid_r;
  slot_t               keep_slot_r;
  logic [TRACKERS-1:0] keep_onehot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_valid_r  <= 1'b0;
      keep_onehot_r <= '0;
    end else begin
      keep_valid_r  <= i_keep_valid;
      keep_onehot_r <= i_keep_valid ? (TRACKERS'(1) << i_keep_trk[SLOT_W-1:0]) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    keep_slot_r <= i_keep_trk[SLOT_W-1:0];
  end

  // The clear also comes as a one-hot register of its own, which the slot
  // state and the bank pipelines' stale checks take without a decode
  logic [TRACKERS-1:0] clear_onehot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_onehot_r <= '0;
    end else begin
      clear_onehot_r <= i_alloc_valid ? (TRACKERS'(1) << i_alloc_trk[SLOT_W-1:0]) : '0;
    end
  end

  assign gen_now = gen_r ^ clear_onehot_r;

  // A line read ahead and dropped by its decision. Nothing writes the slot
  // before the beats that the decision asks for, so the generation stays.
  logic                drop_valid_r;
  slot_t               drop_slot_r;
  logic [TRACKERS-1:0] drop_onehot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_valid_r  <= 1'b0;
      drop_onehot_r <= '0;
    end else begin
      drop_valid_r  <= i_act.valid && i_act.ahead_drop;
      drop_onehot_r <= (i_act.valid && i_act.ahead_drop) ? (TRACKERS'(1) << act_slot) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    drop_slot_r <= act_slot;
  end

  // ---------------------------------------------------------------------
  // Write sources
  // ---------------------------------------------------------------------
  logic  [BEATS-1:0][SRCS-1:0] head_offer;
  logic  [BEATS-1:0][SRCS-1:0] head_valid;
  logic  [BEATS-1:0][SRCS-1:0] pop;
  logic  [BEATS-1:0][SRCS-1:0] urgent;  // queue nearly full, served first
  logic  [      5:0]           overflow;
  slot_t [BEATS-1:0][SRCS-1:0] head_slot;
  logic  [BEATS-1:0][SRCS-1:0] head_gen;
  logic  [BEATS-1:0][SRCS-1:0] head_poison;
  logic  [BEATS-1:0][SRCS-1:0] head_last;
  logic  [BEATS-1:0][SRCS-1:0] head_amo;
  logic  [BEATS-1:0][SRCS-1:0] head_en;
  strb_t [BEATS-1:0][SRCS-1:0] head_strb;
  beat_t [BEATS-1:0][SRCS-1:0] head_data;
  slot_t                       dat_slot;
  logic                        dat_ok;
  logic                        dat_bad;

  // Only write-back data for a tracker that expects it
  assign dat_slot = i_dat_in.trk[SLOT_W-1:0];
  assign dat_ok = (i_dat_in.op == DAT_WB_DATA) && (32'(i_dat_in.trk) < TRACKERS) &&
      i_dat_expect[dat_slot];
  assign dat_bad = i_rst_n && i_dat_in_valid && !dat_ok;

  // A beat taken at the port waits in pvh_data_in's port register for a
  // cycle, where the trackers' late drop finds it
  logic        dat_take_r;
  logic [15:0] dat_info;
  logic [15:0] dat_info_r;
  logic        dat_late;

  assign dat_info = 16'({i_dat_in.op, i_dat_in.src, i_dat_in.trk});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dat_take_r <= 1'b0;
    end else begin
      dat_take_r <= i_dat_in_valid && dat_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dat_in_valid) begin
      dat_info_r <= dat_info;
    end
  end

  assign dat_late = dat_take_r && i_dat_drop;

  pvh_data_in #(
      .TRACKERS(TRACKERS)
  ) u_in (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_gen       (gen_now),
      .i_lr_valid  (i_lr_valid),
      .i_lr_slot   (i_lr.idx[SLOT_W-1:0]),
      .i_lr_beat   (i_lr.beat),
      .i_lr_poison (i_lr.poison),
      .i_lr_data   (i_lr.data),
      .i_dat_valid (i_dat_in_valid && dat_ok),
      .i_dat_drop  (dat_late),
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
      .o_valid     (head_offer),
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
      .o_lr_hold   (o_lr_hold),
      .o_dat_hold  (o_dat_in_hold),
      .o_overflow  (overflow)
  );

  // I/O data owed to a slot, from its first beat until the write's data is
  // complete. A write fills only bytes that are not valid yet, and an
  // owner's recall data is older than the I/O write, so a DATA in beat for
  // such a slot waits at its queue head until the I/O beats are claimed.
  // Memory data may still take the bank ahead of the I/O beat, which is
  // why the recall reply can otherwise arrive first.
  logic [TRACKERS-1:0] io_started_r;
  logic [TRACKERS-1:0] io_owed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      io_started_r <= '0;
    end else begin
      io_started_r <= io_started_r & ~clear_onehot_r;
      if (i_io_wr_valid) begin
        io_started_r[i_io_wr_trk[SLOT_W-1:0]] <= 1'b1;
      end
    end
  end

  assign io_owed = io_started_r & ~io_loaded_r;

  always_comb begin
    head_valid = head_offer;
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      head_valid[bank][SRC_DAT] = head_offer[bank][SRC_DAT] && !io_owed[head_slot[bank][SRC_DAT]];
    end
  end

  // ---------------------------------------------------------------------
  // Bank pipelines
  // ---------------------------------------------------------------------
  logic       [BEATS-1:0]               x_go;
  logic       [BEATS-1:0]               x_claim;
  logic       [BEATS-1:0]               x_full;
  logic       [BEATS-1:0]               x_merge_take;
  logic       [BEATS-1:0]               x_stale;
  logic       [BEATS-1:0]               x_from_memory;
  logic       [BEATS-1:0]               x_from_io;
  logic       [BEATS-1:0]               x_io_valid;
  logic       [BEATS-1:0]               x_copy;
  slot_t      [BEATS-1:0]               x_slot;
  logic       [BEATS-1:0][TRACKERS-1:0] x_onehot;
  strb_t      [BEATS-1:0]               x_eff;
  logic       [BEATS-1:0]               x_poison;
  logic       [BEATS-1:0]               x_last;
  logic       [BEATS-1:0]               x_amo;
  logic       [BEATS-1:0]               x_en;
  beat_t      [BEATS-1:0]               x_data;
  logic       [BEATS-1:0]               x_slot_poison;

  logic       [BEATS-1:0]               port_asked;
  logic       [BEATS-1:0]               io_take;
  logic       [BEATS-1:0]               amo_take;
  logic       [BEATS-1:0]               port_used;
  logic       [BEATS-1:0]               merge_due;
  logic                                 port_due;
  logic                                 lw_take;
  slot_t                                lw_slot;
  logic                                 send_read;
  logic                                 send_take;
  logic                                 send_beat;
  logic                                 send_both;
  slot_t                                send_slot;

  beat_t      [BEATS-1:0]               dec_data;
  logic       [BEATS-1:0]               rd_merge;
  slot_t      [BEATS-1:0]               rd_slot;
  strb_t      [BEATS-1:0]               rd_live;
  logic       [BEATS-1:0]               rd_corr;
  logic       [BEATS-1:0]               rd_unc;
  logic       [BEATS-1:0]               rd_copy_unc;
  logic       [BEATS-1:0]               rd_copy_bad;
  logic       [BEATS-1:0][         2:0] rd_corr_words;
  logic       [BEATS-1:0][         2:0] rd_unc_words;
  logic       [BEATS-1:0][        15:0] rd_info;
  logic       [BEATS-1:0]               rd_poison;
  line_addr_t [BEATS-1:0]               rd_addr;
  logic       [BEATS-1:0]               r2_valid;
  slot_t      [BEATS-1:0]               r2_slot;

  for (genvar bank = 0; bank < BEATS; bank++) begin : g_bank
    localparam int unsigned LO = bank * STRB_W;
    localparam logic BANK_BEAT = (bank != 0);

    strb_t [TRACKERS-1:0] bank_valid;
    logic re;
    slot_t raddr;
    logic we;
    slot_t waddr;
    beat_t wbeat;
    logic [3:0] word_corr;
    logic [3:0] word_unc;
    logic [3:0][7:0] word_syn;

    always_comb begin
      for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
        bank_valid[slot] = valid_r[slot][LO+:STRB_W];
      end
    end

    pvh_data_pipe #(
        .TRACKERS(TRACKERS),
        .BANK    (bank)
    ) u_pipe (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_head_valid   (head_valid[bank]),
        .i_head_urgent  (urgent[bank]),
        .i_head_slot    (head_slot[bank]),
        .i_head_gen     (head_gen[bank]),
        .i_head_poison  (head_poison[bank]),
        .i_head_last    (head_last[bank]),
        .i_head_amo     (head_amo[bank]),
        .i_head_en      (head_en[bank]),
        .i_head_strb    (head_strb[bank]),
        .i_head_data    (head_data[bank]),
        .o_pop          (pop[bank]),
        .i_valid        (bank_valid),
        .i_gen          (gen_r),
        .i_clear_onehot (clear_onehot_r),
        .i_stash_rd     (stash_rd_r),
        .i_copy         (copy_r[bank]),
        .i_port_asked   (port_asked[bank]),
        .i_io_take      (io_take[bank]),
        .i_io_slot      (i_io_rd_trk[SLOT_W-1:0]),
        .i_amo_take     (amo_take[bank]),
        .i_amo_slot     (i_amo_rd_trk[SLOT_W-1:0]),
        .i_lw_take      (lw_take),
        .i_lw_slot      (lw_slot),
        .i_send_read    (send_read && (send_both || (send_beat == BANK_BEAT))),
        .i_send_take    (send_take && (send_both || (send_beat == BANK_BEAT))),
        .i_send_slot    (send_slot),
        .o_port_used    (port_used[bank]),
        .o_merge_due    (merge_due[bank]),
        .o_x_go         (x_go[bank]),
        .o_x_claim      (x_claim[bank]),
        .o_x_full       (x_full[bank]),
        .o_x_merge_take (x_merge_take[bank]),
        .o_x_stale      (x_stale[bank]),
        .o_x_from_memory(x_from_memory[bank]),
        .o_x_from_io    (x_from_io[bank]),
        .o_x_io_valid   (x_io_valid[bank]),
        .o_x_copy       (x_copy[bank]),
        .o_x_slot       (x_slot[bank]),
        .o_x_onehot     (x_onehot[bank]),
        .o_x_eff        (x_eff[bank]),
        .o_x_poison     (x_poison[bank]),
        .o_x_last       (x_last[bank]),
        .o_x_amo        (x_amo[bank]),
        .o_x_en         (x_en[bank]),
        .o_x_data       (x_data[bank]),
        .o_re           (re),
        .o_raddr        (raddr),
        .o_we           (we),
        .o_waddr        (waddr),
        .o_wdata        (wbeat),
        .i_rdata        (dec_data[bank]),
        .i_corrected    (word_corr),
        .i_uncorrectable(word_unc),
        .i_syndrome     (word_syn),
        .o_rd_merge     (rd_merge[bank]),
        .o_rd_slot      (rd_slot[bank]),
        .o_rd_live      (rd_live[bank]),
        .o_rd_corr      (rd_corr[bank]),
        .o_rd_unc       (rd_unc[bank]),
        .o_rd_copy_unc  (rd_copy_unc[bank]),
        .o_rd_corr_words(rd_corr_words[bank]),
        .o_rd_unc_words (rd_unc_words[bank]),
        .o_rd_info      (rd_info[bank]),
        .o_r2_valid     (r2_valid[bank]),
        .o_r2_slot      (r2_slot[bank])
    );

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

    assign x_slot_poison[bank] = poison_r[x_slot[bank]][bank];
    assign rd_poison[bank] = poison_r[rd_slot[bank]][bank] || rd_unc[bank];
    assign rd_addr[bank] = addr_r[rd_slot[bank]];
    assign rd_copy_bad[bank] = rd_copy_unc[bank] || copy_poison_r[rd_slot[bank]];
  end

  // Slots with a merge read or write in flight, kept as a register so the
  // job picks do not wait for the decode of the merge stages
  logic [TRACKERS-1:0] inflight_r;

  always_comb begin
    inflight_nxt = '0;
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      if (x_merge_take[bank]) begin
        inflight_nxt[x_slot[bank]] = 1'b1;
      end
      if (rd_merge[bank]) begin
        inflight_nxt[rd_slot[bank]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_nxt;
    end
  end

  assign inflight = inflight_r;

  // A slot is full when both beats are, so the byte masks stay out of the
  // send and memory write picks
  always_comb begin
    line_valid     = '1;
    line_valid_nxt = '1;
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      line_valid     = line_valid & bank_full_r[bank];
      line_valid_nxt = line_valid_nxt & bank_full_nxt[bank];
    end
    full_now = line_valid & ~inflight;
  end

  // DATA_STASH waits for the I/O data, and then for a whole line or for the
  // copy read to have filled both beats
  assign stash_full = io_loaded_r & (line_valid | (copy_r[0] & copy_r[1])) & ~inflight;

  always_comb begin
    for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
      alu_written[slot]     = (alu_r[slot] == ALU_WRITTEN);
      alu_skip[slot]        = (alu_r[slot] == ALU_SKIP);
      alu_written_nxt[slot] = (alu_nxt[slot] == ALU_WRITTEN);
    end
  end

  // ---------------------------------------------------------------------
  // I/O and atomic reads, ahead of every other read
  // ---------------------------------------------------------------------
  slot_t io_slot;
  slot_t amo_slot;
  logic  io_busy;
  logic  amo_busy;
  logic  io_ready;
  logic  amo_ready;
  logic  io_ret_r;
  logic  io_bank_r;
  logic  amo_ret_r;
  logic  amo_bank_r;

  function automatic logic merge_busy(logic merge_r1, slot_t r1_slot, logic merge_r2,
                                      slot_t r2_slot_now, slot_t slot);
    return (merge_r1 && (r1_slot == slot)) || (merge_r2 && (r2_slot_now == slot));
  endfunction

  assign io_slot = i_io_rd_trk[SLOT_W-1:0];
  assign amo_slot = i_amo_rd_trk[SLOT_W-1:0];
  assign io_busy = i_io_rd_beat ? merge_busy(
      rd_merge[1], rd_slot[1], r2_valid[1], r2_slot[1], io_slot
  ) : merge_busy(
      rd_merge[0], rd_slot[0], r2_valid[0], r2_slot[0], io_slot
  );
  assign amo_busy = i_amo_rd_beat ? merge_busy(
      rd_merge[1], rd_slot[1], r2_valid[1], r2_slot[1], amo_slot
  ) : merge_busy(
      rd_merge[0], rd_slot[0], r2_valid[0], r2_slot[0], amo_slot
  );

  // The reset gates only the port readies. A take inside reset touches
  // only registers that the reset clears, and the reset input arrives late,
  // so it stays out of the read port and memory write pick logic.
  assign io_ready = !io_busy;
  assign amo_ready = !amo_busy && !(i_io_rd_valid && io_ready && (i_io_rd_beat == i_amo_rd_beat));
  assign o_io_rd_ready = i_rst_n && io_ready;
  assign o_amo_rd_ready = i_rst_n && amo_ready;

  always_comb begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      port_asked[bank] = (i_io_rd_valid && (i_io_rd_beat == 1'(bank))) ||
          (i_amo_rd_valid && (i_amo_rd_beat == 1'(bank)));
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      io_take[bank]  = i_io_rd_valid && io_ready && (i_io_rd_beat == 1'(bank));
      amo_take[bank] = i_amo_rd_valid && amo_ready && (i_amo_rd_beat == 1'(bank));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      io_ret_r  <= 1'b0;
      amo_ret_r <= 1'b0;
    end else begin
      io_ret_r  <= i_io_rd_valid && io_ready;
      amo_ret_r <= i_amo_rd_valid && amo_ready;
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
  logic  stash_cancel;
  slot_t stash_cancel_slot;

  pvh_data_send #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS)
  ) u_send (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_act          (i_act),
      .i_clear_valid  (clear_valid_r),
      .i_clear_slot   (clear_slot_r),
      .i_full         (full_now),
      .i_stash_full   (stash_full),
      .i_addr         (addr_r),
      .i_x_go         (x_go),
      .i_x_from_memory(x_from_memory),
      .i_x_slot       (x_slot),
      .i_x_onehot     (x_onehot),
      .i_x_eff        (x_eff),
      .i_x_poison     (x_poison),
      .i_x_data       (x_data),
      .i_x_slot_poison(x_slot_poison),
      .i_port_used    (port_used),
      .i_lw_take      (lw_take),
      .o_send_read    (send_read),
      .o_send_take    (send_take),
      .o_send_beat    (send_beat),
      .o_send_both    (send_both),
      .o_send_slot    (send_slot),
      .i_rd_slot      (rd_slot),
      .i_rd_data      (dec_data),
      .i_rd_poison    (rd_poison),
      .i_rd_copy_bad  (rd_copy_bad),
      .o_cancel_valid (stash_cancel),
      .o_cancel_slot  (stash_cancel_slot),
      .i_amo_res_valid(i_amo_res_valid),
      .o_amo_res_ready(o_amo_res_ready),
      .i_amo_res      (i_amo_res),
      .o_dat_out_valid(o_dat_out_valid),
      .i_dat_out_ready(i_dat_out_ready),
      .o_dat_out      (o_dat_out),
      .i_dat_out_crd  (i_dat_out_crd)
  );

  // ---------------------------------------------------------------------
  // Memory write jobs
  // ---------------------------------------------------------------------
  // A memory write yields the read ports to a due merge and to any I/O or
  // atomic read request, known from registers before the takes
  assign port_due = (merge_due != '0) || i_io_rd_valid || i_amo_rd_valid;

  logic  lw_done;
  slot_t lw_done_slot;
  logic  skip_any;
  slot_t skip_slot;

  pvh_data_lw #(
      .TRACKERS(TRACKERS)
  ) u_lw (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_act            (i_act),
      .i_clear_valid    (clear_valid_r),
      .i_clear_slot     (clear_slot_r),
      .i_line_valid     (line_valid),
      .i_io_loaded      (io_loaded_r),
      .i_alu_written    (alu_written),
      .i_alu_skip       (alu_skip),
      .i_inflight       (inflight),
      .i_line_valid_nxt (line_valid_nxt),
      .i_io_loaded_nxt  (io_loaded_nxt),
      .i_alu_written_nxt(alu_written_nxt),
      .i_inflight_nxt   (inflight_nxt),
      .i_addr           (addr_r),
      .i_port_due       (port_due),
      .o_lw_take        (lw_take),
      .o_lw_slot        (lw_slot),
      .i_rd_slot        (rd_slot[0]),
      .i_rd_live        (rd_live),
      .i_rd_poison      (rd_poison),
      .i_rd_data        (dec_data),
      .o_lw_valid       (o_lw_valid),
      .i_lw_ready       (i_lw_ready),
      .o_lw             (o_lw),
      .o_done_valid     (lw_done),
      .o_done_slot      (lw_done_slot),
      .o_skip_valid     (skip_any),
      .o_skip_slot      (skip_slot)
  );

  // ---------------------------------------------------------------------
  // Slot state updates
  // ---------------------------------------------------------------------
  // The two write stages go independently, so the last I/O beat can pass
  // an earlier beat of the same write that still waits in the other bank.
  // The waiting stage then takes over the last flag, and the I/O data is
  // complete only when it goes.
  logic [BEATS-1:0] last_moved_r;
  logic [BEATS-1:0] io_last;
  logic [BEATS-1:0] io_behind;
  logic [BEATS-1:0] io_done;

  always_comb begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      io_last[bank] = x_go[bank] && !x_stale[bank] && (x_last[bank] || last_moved_r[bank]);
      io_behind[bank] = x_io_valid[bank^1] && !x_stale[bank^1] && !x_go[bank^1] &&
          (x_slot[bank^1] == x_slot[bank]);
      io_done[bank] = io_last[bank] && !io_behind[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_moved_r <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        if (io_last[bank^1] && io_behind[bank^1]) begin
          last_moved_r[bank] <= 1'b1;
        end else if (x_go[bank]) begin
          last_moved_r[bank] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    io_loaded_nxt = io_loaded_r;
    alu_nxt       = alu_r;
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      bank_full_nxt[bank] = bank_full_r[bank] | ((x_claim[bank] && x_full[bank]) ? x_onehot[bank] : '0);
      if (io_done[bank]) begin
        io_loaded_nxt[x_slot[bank]] = 1'b1;
      end

      // The atomic's write carries whether it was poisoned. A poisoned
      // atomic leaves the slot as it is, and a line recalled dirty must
      // still reach memory, which holds no other copy.
      if (x_go[bank] && !x_stale[bank] && x_amo[bank]) begin
        alu_nxt[x_slot[bank]] = (x_en[bank] || !mem_read_r[x_slot[bank]]) ? ALU_WRITTEN :
            ALU_SKIP;
      end
      bank_full_nxt[bank] = bank_full_nxt[bank] & ~clear_onehot_r & ~drop_onehot_r;
      for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
        if (keep_onehot_r[slot]) begin
          bank_full_nxt[bank][slot] = (io_mask_r[slot][bank*STRB_W+:STRB_W] == '1);
        end
      end
    end
    io_loaded_nxt = io_loaded_nxt & ~clear_onehot_r;
    if (clear_valid_r) begin
      alu_nxt[clear_slot_r] = ALU_WAIT;
    end
  end

  // Stash copy state. A decision in the clearing cycle is for the new
  // tracker.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_rd_r    <= '0;
      copy_r        <= '0;
      copy_poison_r <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        copy_r[bank] <= (copy_r[bank] | ((x_go[bank] && !x_stale[bank] && x_copy[bank]) ?
            x_onehot[bank] : '0)) & ~clear_onehot_r;
      end
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        if (x_go[bank] && !x_stale[bank] && x_copy[bank] && x_poison[bank]) begin
          copy_poison_r[x_slot[bank]] <= 1'b1;
        end
        if (rd_copy_unc[bank]) begin
          copy_poison_r[rd_slot[bank]] <= 1'b1;
        end
      end
      if (clear_valid_r) begin
        stash_rd_r[clear_slot_r]    <= 1'b0;
        copy_poison_r[clear_slot_r] <= 1'b0;
      end
      if (keep_valid_r) begin
        stash_rd_r[keep_slot_r] <= 1'b0;
        copy_poison_r[keep_slot_r] <= 1'b0;
        for (int unsigned bank = 0; bank < BEATS; bank++) begin
          copy_r[bank][keep_slot_r] <= 1'b0;
        end
      end
      if (i_act.valid && i_act.mem_rd && i_act.stash_read) begin
        stash_rd_r[act_slot] <= 1'b1;
      end
    end
  end

  // Lines read from memory. A decision in the clearing cycle is for the new
  // tracker.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_read_r <= '0;
    end else begin
      if (clear_valid_r) begin
        mem_read_r[clear_slot_r] <= 1'b0;
      end
      if (drop_valid_r) begin
        mem_read_r[drop_slot_r] <= 1'b0;
      end
      if (i_act.valid && i_act.mem_rd) begin
        mem_read_r[act_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_full_r <= '0;
      io_loaded_r <= '0;
      for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
        alu_r[slot] <= ALU_WAIT;
      end
    end else begin
      bank_full_r <= bank_full_nxt;
      io_loaded_r <= io_loaded_nxt;
      alu_r       <= alu_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      poison_r    <= '0;
      full_seen_r <= '0;
      gen_r       <= '0;
    end else begin
      full_seen_r <= full_seen_r | full_now;

      // Writes claim their bytes in the write stage
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        if (x_claim[bank]) begin
          valid_r[x_slot[bank]][bank*STRB_W+:STRB_W] <=
              valid_r[x_slot[bank]][bank*STRB_W+:STRB_W] | x_eff[bank];
          if (x_poison[bank]) begin
            poison_r[x_slot[bank]][bank] <= 1'b1;
          end
        end
        if (rd_unc[bank]) begin
          poison_r[rd_slot[bank]][bank] <= 1'b1;
        end
      end

      // A new tracker starts with an empty slot
      if (clear_valid_r) begin
        valid_r[clear_slot_r]     <= '0;
        poison_r[clear_slot_r]    <= '0;
        full_seen_r[clear_slot_r] <= 1'b0;
        gen_r[clear_slot_r]       <= !gen_r[clear_slot_r];
      end

      // A dropped line read ahead
      if (drop_valid_r) begin
        valid_r[drop_slot_r]     <= '0;
        poison_r[drop_slot_r]    <= '0;
        full_seen_r[drop_slot_r] <= 1'b0;
      end

      // The generation stays, because the write's beats are still good
      if (keep_valid_r) begin
        valid_r[keep_slot_r]     <= io_mask_r[keep_slot_r];
        poison_r[keep_slot_r]    <= '0;
        full_seen_r[keep_slot_r] <= 1'b0;
      end
    end
  end

  // I/O bytes, cleared at allocation like the valid bytes
  always_ff @(posedge i_clk) begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      if (x_claim[bank] && x_from_io[bank]) begin
        io_mask_r[x_slot[bank]][bank*STRB_W+:STRB_W] <=
            io_mask_r[x_slot[bank]][bank*STRB_W+:STRB_W] | x_eff[bank];
      end
    end
    if (clear_valid_r) begin
      io_mask_r[clear_slot_r] <= '0;
    end
  end

  // Addresses hold no control state
  always_ff @(posedge i_clk) begin
    if (i_act.valid) begin
      addr_r[act_slot] <= i_act.addr;
    end
  end

  // ---------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------
  logic [TRACKERS-1:0] evt_full_r;
  logic [TRACKERS-1:0] evt_wr_r;
  logic [TRACKERS-1:0] evt_stash_cancel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_full_r         <= '0;
      evt_wr_r           <= '0;
      evt_stash_cancel_r <= '0;
    end else begin
      evt_full_r <= full_now & ~full_seen_r & ~clear_onehot_r & ~drop_onehot_r;
      evt_stash_cancel_r <= stash_cancel ? (TRACKERS'(1'b1) << stash_cancel_slot) : '0;
      evt_wr_r <= '0;
      if (lw_done) begin
        evt_wr_r[lw_done_slot] <= 1'b1;
      end
      if (skip_any) begin
        evt_wr_r[skip_slot] <= 1'b1;
      end
    end
  end

  assign o_evt_full = evt_full_r;
  assign o_evt_wr = evt_wr_r;
  assign o_evt_stash_cancel = evt_stash_cancel_r;

  // ---------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------
  pvh_data_err u_err (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_overflow     (overflow),
      .i_rd_corr      (rd_corr),
      .i_rd_unc       (rd_unc | rd_copy_unc),
      .i_rd_corr_words(rd_corr_words),
      .i_rd_unc_words (rd_unc_words),
      .i_rd_info      (rd_info),
      .i_rd_addr      (rd_addr),
      .i_dat_bad      (dat_bad),
      .i_dat_info     (dat_info),
      .i_dat_late     (dat_late),
      .i_dat_late_info(dat_info_r),
      .o_err          (o_err),
      .o_err_cnt      (o_err_cnt)
  );

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [TRACKERS-1:0] inflight_now;

  always_comb begin
    inflight_now = '0;
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      if (rd_merge[bank]) begin
        inflight_now[rd_slot[bank]] = 1'b1;
      end
      if (r2_valid[bank]) begin
        inflight_now[r2_slot[bank]] = 1'b1;
      end
    end
  end

  logic [BEATS-1:0][TRACKERS-1:0] bank_full_bytes;

  always_comb begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      for (int unsigned slot = 0; slot < TRACKERS; slot++) begin
        bank_full_bytes[bank][slot] = (valid_r[slot][bank*STRB_W+:STRB_W] == '1);
      end
    end
  end

  a_inflight_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r == inflight_now);
  a_full_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_full_r == bank_full_bytes);
  a_queues_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow == '0);

  // I/O write beats. The I/O queue cannot hold the port off, so its depth
  // rests on these rules: one slot per write, walking up the line, and no
  // beat in the cycle after a write's last beat.
  logic  io_open_r;
  slot_t io_open_slot_r;
  logic  io_open_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      io_open_r <= 1'b0;
    end else if (i_io_wr_valid) begin
      io_open_r <= !i_io_wr_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_io_wr_valid) begin
      io_open_slot_r <= i_io_wr_trk[SLOT_W-1:0];
      io_open_beat_r <= i_io_wr_beat;
    end
  end

  a_io_wr_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_io_wr_valid && io_open_r |->
      (i_io_wr_trk[SLOT_W-1:0] == io_open_slot_r) && (i_io_wr_beat >= io_open_beat_r));
  a_io_wr_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_io_wr_valid && i_io_wr_last |=> !i_io_wr_valid);
  // Reads taken inside reset return nothing afterwards
  a_no_read_out_of_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_io_rd_data_valid && !o_amo_rd_data_valid);
  // The copy read fills beats only while the slot's memory read is a stash
  // read
  a_copy_stash_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((copy_r[0] | copy_r[1]) & ~stash_rd_r) == '0);
  // The I/O data is complete only once every beat of the write is claimed
  for (genvar bank = 0; bank < BEATS; bank++) begin : g_io_check
    a_io_loaded_after_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        x_io_valid[bank] && !x_stale[bank] |-> !io_loaded_r[x_slot[bank]]);
    a_last_moved_io :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        last_moved_r[bank] |-> x_io_valid[bank]);
  end
  // No byte of an I/O write's slot is claimed by another source before
  // the write's own beats, which would turn the newer I/O bytes away
  for (genvar bank = 0; bank < BEATS; bank++) begin : g_io_first_claim
    a_io_claims_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        x_claim[bank] && !x_from_io[bank] |-> !io_owed[x_slot[bank]]);
  end
  a_alloc_idle_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_valid_r |-> !inflight[clear_slot_r]);
  // A write stage claims bytes of the slot in this cycle
  function automatic logic claimed(logic [BEATS-1:0] claim, slot_t [BEATS-1:0] claim_slot,
                                   slot_t slot);
    logic any;
    any = 1'b0;
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      any = any || (claim[bank] && (claim_slot[bank] == slot));
    end
    return any;
  endfunction

  // A slot is cut back only once its I/O beats are in and nothing else
  // writes it
  logic keep_claim;
  logic drop_claim;

  assign keep_claim = claimed(x_claim, x_slot, keep_slot_r);
  assign drop_claim = claimed(x_claim, x_slot, drop_slot_r);

  a_clear_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_onehot_r == (clear_valid_r ? (TRACKERS'(1) << clear_slot_r) : '0));
  a_keep_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      keep_onehot_r == (keep_valid_r ? (TRACKERS'(1) << keep_slot_r) : '0));
  a_keep_idle_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      keep_valid_r |-> !inflight[keep_slot_r] && io_loaded_r[keep_slot_r] && !keep_claim &&
      !(clear_valid_r && (clear_slot_r == keep_slot_r)));
  // A dropped line is cleared from a slot that nothing writes or merges
  // into, and that no clear or cut-back meets
  a_drop_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_onehot_r == (drop_valid_r ? (TRACKERS'(1) << drop_slot_r) : '0));
  a_drop_idle_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_valid_r |-> !inflight[drop_slot_r] && !drop_claim && line_valid[drop_slot_r] &&
      !(clear_valid_r && (clear_slot_r == drop_slot_r)) &&
      !(keep_valid_r && (keep_slot_r == drop_slot_r)));
  a_trk_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lr_valid |-> 32'(i_lr.idx) < TRACKERS) and
      (i_alloc_valid |-> 32'(i_alloc_trk) < TRACKERS) and
      (i_keep_valid |-> 32'(i_keep_trk) < TRACKERS) and
      (i_io_wr_valid |-> 32'(i_io_wr_trk) < TRACKERS) and
      (i_io_rd_valid |-> 32'(i_io_rd_trk) < TRACKERS) and
      (i_amo_rd_valid |-> 32'(i_amo_rd_trk) < TRACKERS) and
      (i_amo_wr_valid |-> 32'(i_amo_wr_trk) < TRACKERS));
`endif

endmodule
