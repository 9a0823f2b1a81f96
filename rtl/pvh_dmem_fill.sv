// Fill side of the directory memory. Each tracker has one fill slot; a
// queued fill is checked against the write side's queued blocks, then read
// from memory. A request that finds no fill queued skips the queue and goes
// from its entry register to the pick or check register. Read beats are
// checked and corrected on arrival and kept in two RAM banks until the
// directory cache takes the block. A block whose last beat finds the output
// idle goes out in the next cycle, that beat from a register of its own.
module pvh_dmem_fill
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SETS = FULL_SETS
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Directory cache side
    input  logic      i_fill_req_valid,
    input  fill_req_t i_fill_req,
    output logic      o_fill_valid,
    input  logic      i_fill_ready,
    output fill_t     o_fill,

    // Write side: queued blocks, progress
    output blk_t o_chk_blk,
    input  logic i_chk_busy,
    input  logic i_release,

    // Memory master: block reads
    output logic            o_rd_valid,
    input  logic            i_rd_ready,
    output axi_addr_t       o_rd_addr,
    output logic      [5:0] o_rd_idx,
    input  logic            i_rdata_valid,
    input  rd_beat_t        i_rdata,

    output err_evt_t o_err,
    output err_cnt_t o_err_cnt
);

  localparam int unsigned FILLS = TRACKERS;
  localparam int unsigned FILL_W = $clog2(FILLS);
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = FILLS / GROUP;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned IN_GROUP_W = $clog2(GROUP);

  typedef logic [FILL_W-1:0] fill_idx_t;

  typedef enum logic [2:0] {
    FILL_FREE   = 3'd0,
    FILL_QUEUED = 3'd1,  // waiting for the check stage
    FILL_CHECK  = 3'd2,
    FILL_HELD   = 3'd3,  // a write to the block is still queued
    FILL_READ   = 3'd4,  // read issued, beats due
    FILL_DONE   = 3'd5,  // both beats in, waiting for the output
    FILL_OUT    = 3'd6   // on o_fill
  } fill_state_e;

  // Entry installed for an uncorrectable one
  localparam dir_entry_t RECOVER_ENTRY = '{
      recover: 1'b1,
      sharers: build_sharers(AGENTS),
      owner: '0,
      state: DIR_S
  };

  logic [ENTRY_CHK_W-1:0] recover_check;
  dir_cw_t recover_cw;

  pvh_secded_enc #(
      .DATA_W(ENTRY_W),
      .CHK_W (ENTRY_CHK_W)
  ) u_enc_recover (
      .i_data (RECOVER_ENTRY),
      .o_check(recover_check)
  );

  assign recover_cw = '{check_n: ~recover_check, entry: RECOVER_ENTRY};

  // ---------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------
  fill_state_e fill_state_r[FILLS];
  blk_t fill_blk_r[FILLS];
  set_t fill_set_r[FILLS];
  way_t fill_way_r[FILLS];
  logic [BEATS-1:0] fill_got_r[FILLS];
  logic fill_dirty_r[FILLS];

  // ---------------------------------------------------------------------
  // Pick one queued slot a cycle for the check stage
  // ---------------------------------------------------------------------
  logic [FILLS-1:0] fill_queued;
  logic [FILLS-1:0] arb_grant;
  fill_idx_t arb_index;
  logic arb_valid;
  logic pick;

  logic chk_valid_r;
  fill_idx_t chk_slot_r;
  blk_t chk_blk_r;
  logic chk_hold;
  logic chk_go;
  logic chk_park;
  logic ar_free_r;

  logic s1_valid_r;
  fill_idx_t s1_idx_r;
  logic s1_move;
  axi_addr_t s1_addr;
  logic ar_valid_r;
  axi_addr_t ar_addr_r;
  fill_idx_t ar_idx_r;

  for (genvar f = 0; f < FILLS; f++) begin : g_fill_vec
    assign fill_queued[f] = (fill_state_r[f] == FILL_QUEUED);
  end

  // Round robin in two levels, among groups of eight slots and within the
  // chosen group, to keep a 64-bit carry chain out of the pick
  logic [GROUPS-1:0] group_req;
  logic [GROUPS-1:0] group_grant;
  logic [GROUP_W-1:0] group_index;
  logic [GROUPS-1:0][GROUP-1:0] in_grant;
  logic [GROUPS-1:0][IN_GROUP_W-1:0] in_index;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic unused_valid;

    assign group_req[g] = (fill_queued[g*GROUP+:GROUP] != '0);

    pvh_arb_rr #(
        .N(GROUP)
    ) u_in_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (fill_queued[g*GROUP+:GROUP]),
        .i_advance(pick && group_grant[g]),
        .o_grant  (in_grant[g]),
        .o_index  (in_index[g]),
        .o_valid  (unused_valid)
    );

    assign arb_grant[g*GROUP+:GROUP] = in_grant[g] & {GROUP{group_grant[g]}};
  end

  if (GROUPS > 1) begin : g_group_arb
    logic unused_valid;

    pvh_arb_rr #(
        .N(GROUPS)
    ) u_group_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (group_req),
        .i_advance(pick),
        .o_grant  (group_grant),
        .o_index  (group_index),
        .o_valid  (unused_valid)
    );
  end else begin : g_one_group
    assign group_grant = group_req;
    assign group_index = '0;
  end

  assign arb_valid = (group_req != '0);
  assign arb_index = fill_idx_t'({group_index, in_index[group_index]});

  // Victims whose credit is taken count as queued writes of their block
  assign o_chk_blk = chk_blk_r;
  assign chk_hold  = i_chk_busy;
  assign s1_move   = s1_valid_r && !ar_valid_r;
  assign chk_go    = chk_valid_r && !chk_hold && ar_free_r;
  assign chk_park  = chk_valid_r && chk_hold;

  // The pick is registered before its block is read for the check
  logic pk_valid_r;
  fill_idx_t pk_slot_r;
  logic pk_move;
  logic chk_free;
  logic skip_chk;
  logic skip_pk;

  // Requests come from the D3 decision and are registered on entry
  logic req_valid_r;
  fill_req_t req_r;
  fill_idx_t req_slot;

  assign chk_free = !chk_valid_r || chk_go || chk_park;
  assign pk_move  = pk_valid_r && chk_free;
  assign pick     = arb_valid && (!pk_valid_r || pk_move);

  // With no fill queued, a new request takes the check register when the
  // pick register is empty, or else the pick register when it frees
  assign skip_chk = req_valid_r && !arb_valid && !pk_valid_r && chk_free;
  assign skip_pk  = req_valid_r && !arb_valid && !skip_chk && (!pk_valid_r || pk_move);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pk_valid_r  <= 1'b0;
      chk_valid_r <= 1'b0;
    end else begin
      if (pick || skip_pk) begin
        pk_valid_r <= 1'b1;
      end else if (pk_move) begin
        pk_valid_r <= 1'b0;
      end
      if (pk_move || skip_chk) begin
        chk_valid_r <= 1'b1;
      end else if (chk_go || chk_park) begin
        chk_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      pk_slot_r <= arb_index;
    end else if (skip_pk) begin
      pk_slot_r <= req_slot;
    end
    if (pk_move) begin
      chk_slot_r <= pk_slot_r;
      chk_blk_r  <= fill_blk_r[pk_slot_r];
    end else if (skip_chk) begin
      chk_slot_r <= req_slot;
      chk_blk_r  <= req_r.blk;
    end
  end

  // Read request in two steps: the block address is added in halves, and the
  // request register loads only when empty, so ARREADY reaches no decision
  // here. One read every two cycles is more than the misses need. The low
  // half is taken whenever the first step is free, not only on a go.
  pvh_dmem_addr u_addr (
      .i_clk (i_clk),
      .i_base(i_cfg.dir_base),
      .i_load(ar_free_r),
      .i_blk (chk_blk_r),
      .o_addr(s1_addr)
  );

  logic s1_valid_nxt;
  logic ar_valid_nxt;

  always_comb begin
    s1_valid_nxt = s1_valid_r;
    if (chk_go) begin
      s1_valid_nxt = 1'b1;
    end else if (s1_move) begin
      s1_valid_nxt = 1'b0;
    end
    ar_valid_nxt = ar_valid_r;
    if (s1_move) begin
      ar_valid_nxt = 1'b1;
    end else if (i_rd_ready) begin
      ar_valid_nxt = 1'b0;
    end
  end

  // Whether the first step can take a block next cycle, kept as a register
  // because it fans out to the address halves and to every fill slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      ar_valid_r <= 1'b0;
      ar_free_r  <= 1'b1;
    end else begin
      s1_valid_r <= s1_valid_nxt;
      ar_valid_r <= ar_valid_nxt;
      ar_free_r  <= !s1_valid_nxt || !ar_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chk_go) begin
      s1_idx_r <= chk_slot_r;
    end
    if (s1_move) begin
      ar_addr_r <= s1_addr;
      ar_idx_r  <= s1_idx_r;
    end
  end

  assign o_rd_valid = ar_valid_r;
  assign o_rd_addr  = ar_addr_r;
  assign o_rd_idx   = 6'(ar_idx_r);

  // ---------------------------------------------------------------------
  // Read beats: check, correct and store
  // ---------------------------------------------------------------------
  logic rb_valid_r;
  rd_beat_t rb_r;
  fill_idx_t rb_slot;
  dir_word_t rb_word;
  logic [ENTRIES_PER_WORD-1:0] rb_corr;
  logic [ENTRIES_PER_WORD-1:0] rb_ue;
  logic [ENTRIES_PER_WORD-1:0][ENTRY_CHK_W-1:0] rb_syndrome;
  logic rb_error;
  logic rb_last;
  logic cb_valid_r;
  fill_idx_t cb_slot_r;
  logic cb_beat_r;
  logic cb_poison_r;
  logic cb_error_r;
  logic cb_last_r;
  dir_word_t cb_word_r;
  logic [ENTRIES_PER_WORD-1:0] cb_corr_r;
  logic [ENTRIES_PER_WORD-1:0] cb_ue_r;
  logic [ENTRIES_PER_WORD-1:0][ENTRY_CHK_W-1:0] cb_syndrome_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_valid_r <= 1'b0;
    end else begin
      rb_valid_r <= i_rdata_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rdata_valid) begin
      rb_r <= i_rdata;
    end
  end

  assign rb_slot = fill_idx_t'(rb_r.idx);

  for (genvar e = 0; e < ENTRIES_PER_WORD; e++) begin : g_check
    dir_cw_t stored;
    dir_entry_t fixed;
    logic corrected;
    logic uncorrectable;
    logic check_flip;

    assign stored = rb_r.data[e*ENTRY_CW_W+:ENTRY_CW_W];

    pvh_secded_dec #(
        .DATA_W(ENTRY_W),
        .CHK_W (ENTRY_CHK_W)
    ) u_dec (
        .i_data         (stored.entry),
        .i_check        (~stored.check_n),
        .o_data         (fixed),
        .o_syndrome     (rb_syndrome[e]),
        .o_corrected    (corrected),
        .o_uncorrectable(uncorrectable)
    );

    // A flipped data bit leaves the stored check bits right for the
    // corrected data, so only a flipped check bit needs new check bits.
    assign check_flip = ($countones(rb_syndrome[e]) == 1);

    assign rb_corr[e] = corrected && !rb_r.poison;
    assign rb_ue[e]   = uncorrectable || rb_r.poison;

    always_comb begin
      if (rb_ue[e]) begin
        rb_word[e*ENTRY_CW_W+:ENTRY_CW_W] = recover_cw;
      end else if (check_flip) begin
        rb_word[e*ENTRY_CW_W+:ENTRY_CW_W] = {stored.check_n ^ rb_syndrome[e], fixed};
      end else begin
        rb_word[e*ENTRY_CW_W+:ENTRY_CW_W] = {stored.check_n, fixed};
      end
    end
  end

  assign rb_error = (rb_corr != '0) || (rb_ue != '0);

  // The other beat is in, or is one stage ahead and not yet counted
  assign rb_last = rb_valid_r && (fill_got_r[rb_slot][~rb_r.beat] ||
      (cb_valid_r && (cb_slot_r == rb_slot) && (cb_beat_r != rb_r.beat)));

  // Checked beat, registered before it is stored and logged

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cb_valid_r <= 1'b0;
      cb_last_r  <= 1'b0;
    end else begin
      cb_valid_r <= rb_valid_r;
      cb_last_r  <= rb_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rb_valid_r) begin
      cb_slot_r     <= rb_slot;
      cb_beat_r     <= rb_r.beat;
      cb_poison_r   <= rb_r.poison;
      cb_error_r    <= rb_error;
      cb_word_r     <= rb_word;
      cb_corr_r     <= rb_corr;
      cb_ue_r       <= rb_ue;
      cb_syndrome_r <= rb_syndrome;
    end
  end

  // Block storage, one bank per beat
  dir_word_t bank_rdata[BEATS];
  logic out_read;
  logic out_skip;
  fill_idx_t out_head;
  fill_idx_t out_raddr;

  assign out_raddr = out_skip ? cb_slot_r : out_head;

  for (genvar b = 0; b < BEATS; b++) begin : g_bank
    pvh_ram_1r1w #(
        .DEPTH(FILLS),
        .WIDTH(DWORD_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_re   (out_read || out_skip),
        .i_raddr(out_raddr),
        .o_rdata(bank_rdata[b]),
        .i_we   (cb_valid_r && (cb_beat_r == (b != 0))),
        .i_waddr(cb_slot_r),
        .i_wdata(cb_word_r)
    );
  end

  // ---------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------
  logic out_valid_r;
  fill_idx_t out_slot_r;
  logic out_fire;

  // A write accepted in the memory master releases held fills one cycle
  // later, which keeps AWREADY out of the slot table
  logic release_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= 1'b0;
    end else begin
      release_r <= i_release;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= i_fill_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fill_req_valid) begin
      req_r <= i_fill_req;
    end
  end

  assign req_slot = fill_idx_t'(req_r.trk);

  always_ff @(posedge i_clk) begin
    for (int unsigned f = 0; f < FILLS; f++) begin
      if (!i_rst_n) begin
        fill_state_r[f] <= FILL_FREE;
        fill_got_r[f]   <= '0;
        fill_dirty_r[f] <= 1'b0;
      end else begin
        case (fill_state_r[f])
          FILL_FREE: begin
            if (req_valid_r && (req_slot == fill_idx_t'(f))) begin
              fill_state_r[f] <= (skip_chk || skip_pk) ? FILL_CHECK : FILL_QUEUED;
              fill_got_r[f]   <= '0;
              fill_dirty_r[f] <= 1'b0;
            end
          end
          FILL_QUEUED: begin
            if (pick && arb_grant[f]) begin
              fill_state_r[f] <= FILL_CHECK;
            end
          end
          FILL_CHECK: begin
            if (chk_go && (chk_slot_r == fill_idx_t'(f))) begin
              fill_state_r[f] <= FILL_READ;
            end else if (chk_park && (chk_slot_r == fill_idx_t'(f))) begin
              fill_state_r[f] <= release_r ? FILL_QUEUED : FILL_HELD;
            end
          end
          FILL_HELD: begin
            if (release_r) begin
              fill_state_r[f] <= FILL_QUEUED;
            end
          end
          FILL_READ: begin
            if (cb_valid_r && (cb_slot_r == fill_idx_t'(f))) begin
              fill_got_r[f][cb_beat_r] <= 1'b1;
              fill_dirty_r[f] <= fill_dirty_r[f] || cb_error_r;
              if (cb_last_r) begin
                fill_state_r[f] <= out_skip ? FILL_OUT : FILL_DONE;
              end
            end
          end
          FILL_DONE: begin
            if (out_read && (out_head == fill_idx_t'(f))) begin
              fill_state_r[f] <= FILL_OUT;
            end
          end
          FILL_OUT: begin
            if (out_fire && (out_slot_r == fill_idx_t'(f))) begin
              fill_state_r[f] <= FILL_FREE;
            end
          end
          default: fill_state_r[f] <= FILL_FREE;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_valid_r) begin
      fill_blk_r[req_slot] <= req_r.blk;
      fill_set_r[req_slot] <= req_r.set;
      fill_way_r[req_slot] <= req_r.way;
    end
  end

  // ---------------------------------------------------------------------
  // Output in completion order
  // ---------------------------------------------------------------------
  logic out_empty;
  logic out_full;
  logic [$clog2(FILLS+1)-1:0] out_count;
  set_t out_set_r;
  way_t out_way_r;
  logic out_dirty_r;
  logic out_head_dirty;

  set_t out_head_set;
  way_t out_head_way;
  logic out_last_dirty;
  logic byp_valid_r;
  logic byp_beat_r;
  dir_word_t byp_word_r;

  // The block's dirty bit is final with its last beat, so it is queued
  // beside the slot rather than looked up behind the queue's read. The set
  // and way ride along too, which keeps the slot table's read off the
  // queue's read pointer.
  pvh_fifo #(
      .WIDTH(int'(FILL_W) + 1 + int'($bits(set_t)) + int'($bits(way_t))),
      .DEPTH(FILLS)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (cb_last_r && !out_skip),
      .i_data ({fill_set_r[cb_slot_r], fill_way_r[cb_slot_r], out_last_dirty, cb_slot_r}),
      .o_full (out_full),
      .i_pop  (out_read),
      .o_data ({out_head_set, out_head_way, out_head_dirty, out_head}),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign out_last_dirty = fill_dirty_r[cb_slot_r] || cb_error_r;
  assign out_fire = out_valid_r && i_fill_ready;
  assign out_read = !out_empty && (!out_valid_r || i_fill_ready);

  // With the queue empty, the block of the last beat skips it. Its other
  // beat is read from the bank in the same cycle, but the last beat is
  // written to its bank only now, so it is taken from the check register.
  assign out_skip = cb_last_r && out_empty && (!out_valid_r || i_fill_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      byp_valid_r <= 1'b0;
    end else begin
      if (out_read || out_skip) begin
        out_valid_r <= 1'b1;
      end else if (i_fill_ready) begin
        out_valid_r <= 1'b0;
      end
      if (out_read || out_skip) begin
        byp_valid_r <= out_skip;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_skip) begin
      out_slot_r  <= cb_slot_r;
      out_set_r   <= fill_set_r[cb_slot_r];
      out_way_r   <= fill_way_r[cb_slot_r];
      out_dirty_r <= out_last_dirty;
      byp_beat_r  <= cb_beat_r;
      byp_word_r  <= cb_word_r;
    end else if (out_read) begin
      out_slot_r  <= out_head;
      out_set_r   <= out_head_set;
      out_way_r   <= out_head_way;
      out_dirty_r <= out_head_dirty;
    end
  end

  // The RAM output holds until the next read, which waits for the handshake
  dir_word_t out_word[BEATS];

  for (genvar b = 0; b < BEATS; b++) begin : g_out_word
    assign out_word[b] = (byp_valid_r && (byp_beat_r == (b != 0))) ? byp_word_r : bank_rdata[b];
  end

  assign o_fill_valid = out_valid_r;
  assign o_fill = '{
          trk: trk_t'(out_slot_r),
          set: out_set_r,
          way: out_way_r,
          dirty: out_dirty_r,
          data: {out_word[1], out_word[0]}
      };

  // ---------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------
  pvh_dmem_err u_err (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_cfg     (i_cfg),
      .i_valid   (cb_valid_r),
      .i_error   (cb_error_r),
      .i_blk     (fill_blk_r[cb_slot_r]),
      .i_beat    (cb_beat_r),
      .i_poison  (cb_poison_r),
      .i_corr    (cb_corr_r),
      .i_ue      (cb_ue_r),
      .i_syndrome(cb_syndrome_r),
      .o_err     (o_err),
      .o_err_cnt (o_err_cnt)
  );

  // Queue depth, which the output does not need
  logic unused_ok;
  assign unused_ok = ^out_count;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  logic rd_hold;
  logic fill_hold;

  assign rd_hold   = o_rd_valid && !i_rd_ready;
  assign fill_hold = o_fill_valid && !i_fill_ready;

  a_one_fill_per_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid_r |-> (32'(req_r.trk) < TRACKERS) &&
                         (fill_state_r[req_slot] == FILL_FREE));
  a_fill_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid_r |-> (32'(req_r.set) < SETS));
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rb_valid_r |-> (32'(rb_r.idx) < FILLS) && (fill_state_r[rb_slot] == FILL_READ) &&
                   !fill_got_r[rb_slot][rb_r.beat]);
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cb_last_r |-> !out_full);
  a_skip_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(out_skip && out_read) && !(skip_chk && pk_move) && !(skip_pk && pick));
  a_out_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_read |-> (fill_state_r[out_head] == FILL_DONE));
  a_skip_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_skip |-> (fill_state_r[cb_slot_r] == FILL_READ) && fill_got_r[cb_slot_r][~cb_beat_r]);
  a_out_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_read |-> (out_head_dirty == fill_dirty_r[out_head]));
  a_out_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_read |-> (out_head_set == fill_set_r[out_head]) && (out_head_way == fill_way_r[out_head]));
  a_read_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_move |-> (s1_addr == dir_block_addr(
      i_cfg, fill_blk_r[s1_idx_r]
  )));
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_hold |=> o_rd_valid && $stable(
      {o_rd_addr, o_rd_idx}
  ));
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_hold |=> o_fill_valid && $stable(
      o_fill
  ));
  a_ar_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_free_r == (!s1_valid_r || !ar_valid_r));
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> $onehot(arb_grant));
`endif

endmodule
