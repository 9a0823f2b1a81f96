// Read side of the memory master. Line reads sit in a table indexed by
// tracker and directory-block reads in a table of block slots, each until
// its last R beat. A read behind a pushed write to its address waits for
// the B of the newest such write. Queued reads are picked round-robin into a one-hot
// pick register, and the picked entry's ID and address are selected as AR
// loads; a D3 line read loads the AR register directly when nothing is
// queued, so it keeps its one-cycle path to ARVALID.
module pvh_axim_rd
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS   = FULL_TRACKERS,
    parameter int unsigned AXI_READS  = FULL_AXI_READS,
    parameter int unsigned AXI_WRITES = FULL_AXI_WRITES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live,

    // Line reads decided in D3
    input act_t i_act,

    // Directory block reads
    input  logic            i_br_valid,
    output logic            o_br_ready,
    input  axi_addr_t       i_br_addr,
    input  logic      [5:0] i_br_idx,

    // Read data to the data slots and the directory memory
    output logic     o_lr_valid,
    output rd_beat_t o_lr,
    output logic     o_brd_valid,
    output rd_beat_t o_brd,

    // Same-address checks against the write side
    output logic [        AXI_ADDR_W-7:0] o_act_maddr,
    output logic [        AXI_ADDR_W-7:0] o_br_maddr,
    input  logic                          i_act_ws_hit,
    input  logic [$clog2(AXI_WRITES)-1:0] i_act_ws_slot,
    input  logic                          i_br_ws_hit,
    input  logic [$clog2(AXI_WRITES)-1:0] i_br_ws_slot,
    input  logic                          i_wr_fire,
    input  logic [        AXI_ADDR_W-7:0] i_wr_maddr,
    input  logic [$clog2(AXI_WRITES)-1:0] i_ws_alloc,
    input  logic [        AXI_ADDR_W-7:0] i_chk_maddr,
    output logic                          o_chk_rd_hit,
    input  logic                          i_b_valid,
    input  logic [$clog2(AXI_WRITES)-1:0] i_b_slot,

    // AXI4 AR and R
    output logic                       o_arvalid,
    input  logic                       i_arready,
    output logic      [  AXI_ID_W-1:0] o_arid,
    output axi_addr_t                  o_araddr,
    output logic      [           7:0] o_arlen,
    output logic      [           2:0] o_arsize,
    output logic      [           1:0] o_arburst,
    input  logic                       i_rvalid,
    input  logic      [  AXI_ID_W-1:0] i_rid,
    input  logic      [AXI_DATA_W-1:0] i_rdata,
    input  logic      [           1:0] i_rresp,
    input  logic                       i_rlast,
    input  logic                       i_ruser,

    // Poisoned read, in the cycle of its last beat
    output err_evt_t o_err
);

  localparam int unsigned BLK_SLOTS = TRACKERS;
  localparam int unsigned RD_ENTRIES = TRACKERS + BLK_SLOTS;
  localparam int unsigned RE_W = $clog2(RD_ENTRIES);
  localparam int unsigned BS_W = $clog2(BLK_SLOTS);
  localparam int unsigned WS_W = $clog2(AXI_WRITES);
  localparam int unsigned RCNT_W = $clog2(AXI_READS + 1);
  localparam int unsigned MADDR_W = AXI_ADDR_W - 6;
  localparam logic [1:0] KIND_LINE = 2'b00;
  localparam logic [1:0] KIND_BLOCK = 2'b01;

  typedef logic [MADDR_W-1:0] maddr_t;
  typedef logic [AXI_ID_W-1:0] id_t;

  // Read table. The addresses stay in flops because every write compares
  // against all of them at once.
  logic [RD_ENTRIES-1:0] rd_valid_r;
  logic [RD_ENTRIES-1:0] rd_queued_r;
  logic [RD_ENTRIES-1:0] rd_wait_r;
  logic [RD_ENTRIES-1:0] rd_beat_r;
  logic [RD_ENTRIES-1:0] rd_pois_r;
  logic [WS_W-1:0] rd_wait_slot_r[RD_ENTRIES];
  maddr_t rd_addr_r[RD_ENTRIES];
  logic [5:0] blk_idx_r[BLK_SLOTS];
  maddr_t rd_maddr[RD_ENTRIES];
  id_t rd_id[RD_ENTRIES];
  logic [RCNT_W-1:0] rd_out_cnt_r;

  // Per-entry memory address and ID
  for (genvar e = 0; e < RD_ENTRIES; e++) begin : g_rd_view
    if (e < TRACKERS) begin : g_line
      assign rd_maddr[e] = maddr_t'(rd_addr_r[e][LINE_W-1:HASH_W]);
      assign rd_id[e] = {KIND_LINE, 6'(e)};
    end else begin : g_block
      assign rd_maddr[e] = rd_addr_r[e];
      assign rd_id[e] = {KIND_BLOCK, blk_idx_r[e-TRACKERS]};
    end
  end


  // ---------------------------------------------------------------------
  // Read intake
  // ---------------------------------------------------------------------
  logic act_rd;
  maddr_t act_maddr;
  logic act_same_wr;
  logic act_hazard;
  logic [WS_W-1:0] act_wait_slot;
  logic br_fire;
  maddr_t br_maddr;
  logic br_same_wr;
  logic br_hazard;
  logic [WS_W-1:0] br_wait_slot;
  logic [BLK_SLOTS-1:0] blk_valid;
  logic [BLK_SLOTS-1:0] blk_alloc_vec;
  logic [BS_W-1:0] blk_alloc;
  logic [BLK_SLOTS-1:0] unused_blk_above;
  logic blk_avail;
  logic blk_dup;

  assign act_rd        = i_act.valid && i_act.mem_rd;
  assign act_maddr     = maddr_t'(i_act.addr[LINE_W-1:HASH_W]);
  assign br_maddr      = i_br_addr[AXI_ADDR_W-1:6];
  assign o_act_maddr   = act_maddr;
  assign o_br_maddr    = br_maddr;

  // A write pushed in this cycle counts as older than a read arriving in
  // this cycle and is the newest to its address, so the read then waits
  // for the slot that write takes.
  assign act_same_wr   = i_wr_fire && (i_wr_maddr == act_maddr);
  assign br_same_wr    = i_wr_fire && (i_wr_maddr == br_maddr);
  assign act_hazard    = i_act_ws_hit || act_same_wr;
  assign br_hazard     = i_br_ws_hit || br_same_wr;
  assign act_wait_slot = act_same_wr ? i_ws_alloc : i_act_ws_slot;
  assign br_wait_slot  = br_same_wr ? i_ws_alloc : i_br_ws_slot;

  // Block-read slot, one outstanding read per block index
  assign blk_valid     = rd_valid_r[RD_ENTRIES-1:TRACKERS];

  pvh_axim_first #(
      .N(BLK_SLOTS)
  ) u_blk_free (
      .i_vec   (~blk_valid),
      .o_onehot(blk_alloc_vec),
      .o_index (blk_alloc),
      .o_above (unused_blk_above),
      .o_any   (blk_avail)
  );

  always_comb begin
    blk_dup = 1'b0;
    for (int unsigned b = 0; b < BLK_SLOTS; b++) begin
      if (blk_valid[b] && (blk_idx_r[b] == i_br_idx)) begin
        blk_dup = 1'b1;
      end
    end
  end

  assign o_br_ready = i_live && blk_avail && !blk_dup;
  assign br_fire    = i_br_valid && o_br_ready;

  // ---------------------------------------------------------------------
  // Write check: a pushed write waits for every read of its address that
  // waits for no write. Reads that came after the push wait for it or for a
  // later write, and a read in this cycle's intake is younger too.
  // ---------------------------------------------------------------------
  logic [RD_ENTRIES-1:0] chk_rd_match;

  for (genvar e = 0; e < RD_ENTRIES; e++) begin : g_chk_rd_cam
    assign chk_rd_match[e] = rd_valid_r[e] && !rd_wait_r[e] && (rd_maddr[e] == i_chk_maddr);
  end

  assign o_chk_rd_hit = (chk_rd_match != '0);

  // ---------------------------------------------------------------------
  // Pick register: the round-robin choice among queued reads, a cycle
  // ahead of AR
  // ---------------------------------------------------------------------
  logic [RD_ENTRIES-1:0] ar_cand;
  logic [RD_ENTRIES-1:0] pick_mask_r;
  logic [RD_ENTRIES-1:0] cand_above;
  logic [RD_ENTRIES-1:0] grant_above;
  logic [RD_ENTRIES-1:0] grant_any;
  logic [RD_ENTRIES-1:0] ar_grant;
  logic [RD_ENTRIES-1:0] mask_above;
  logic [RD_ENTRIES-1:0] mask_any;
  logic [RE_W-1:0] unused_above_idx;
  logic [RE_W-1:0] unused_any_idx;
  logic above_any;
  logic ar_cand_any;
  logic pick_valid_r;
  logic [RD_ENTRIES-1:0] pick_grant_r;
  logic pick_load;
  id_t pick_id;
  maddr_t pick_addr;

  // A picked entry leaves the queue a cycle after the pick, from the
  // registered grant, so it is left out here until then
  assign ar_cand    = rd_queued_r & ~rd_wait_r & ~pick_grant_r;
  assign cand_above = ar_cand & pick_mask_r;

  pvh_axim_first #(
      .N(RD_ENTRIES)
  ) u_pick_above (
      .i_vec   (cand_above),
      .o_onehot(grant_above),
      .o_index (unused_above_idx),
      .o_above (mask_above),
      .o_any   (above_any)
  );

  pvh_axim_first #(
      .N(RD_ENTRIES)
  ) u_pick_any (
      .i_vec   (ar_cand),
      .o_onehot(grant_any),
      .o_index (unused_any_idx),
      .o_above (mask_any),
      .o_any   (ar_cand_any)
  );

  assign ar_grant = above_any ? grant_above : grant_any;

  // The picked entry's ID and address are selected from the registered
  // grant. They hold until AR takes them, because an entry stays valid to
  // its last beat.
  always_comb begin
    pick_id   = '0;
    pick_addr = '0;
    for (int unsigned e = 0; e < RD_ENTRIES; e++) begin
      pick_id   = pick_id | (rd_id[e] & {AXI_ID_W{pick_grant_r[e]}});
      pick_addr = pick_addr | (rd_maddr[e] & {MADDR_W{pick_grant_r[e]}});
    end
  end

  // ---------------------------------------------------------------------
  // AR register
  // ---------------------------------------------------------------------
  logic arvalid_r;
  id_t arid_r;
  maddr_t araddr_r;
  logic ar_free;
  logic rd_cap_ok;
  logic ar_direct;
  logic ar_take;

  assign ar_free = !arvalid_r || i_arready;
  assign rd_cap_ok = (rd_out_cnt_r < RCNT_W'(AXI_READS));
  assign ar_take = ar_free && rd_cap_ok && pick_valid_r;
  assign ar_direct = act_rd && ar_free && rd_cap_ok && !pick_valid_r && !ar_cand_any && !act_hazard;
  assign pick_load = ar_cand_any && (!pick_valid_r || ar_take);

  // Pointer: every entry above the one picked, taken from the pick register
  // a cycle late. A pick in the next cycle still sees the older pointer, but
  // the entry just picked is no longer a candidate.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_mask_r <= '1;
    end else if (pick_valid_r) begin
      pick_mask_r <= RD_ENTRIES'(prefix_or(PICK_W'(pick_grant_r))) << 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else if (pick_load) begin
      pick_valid_r <= 1'b1;
    end else if (ar_take) begin
      pick_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_grant_r <= '0;
    end else if (pick_load) begin
      pick_grant_r <= ar_grant;
    end else if (ar_take) begin
      pick_grant_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
    end else if (ar_direct || ar_take) begin
      arvalid_r <= 1'b1;
    end else if (i_arready) begin
      arvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_direct) begin
      arid_r   <= {KIND_LINE, i_act.trk};
      araddr_r <= act_maddr;
    end else if (ar_take) begin
      arid_r   <= pick_id;
      araddr_r <= pick_addr;
    end
  end

  assign o_arvalid = arvalid_r;
  assign o_arid    = arid_r;
  assign o_araddr  = {araddr_r, 6'd0};
  assign o_arlen   = 8'd1;
  assign o_arsize  = AXI_SIZE_32B;
  assign o_arburst = AXI_BURST_INCR;

  // ---------------------------------------------------------------------
  // R stage: a beat's ID is looked up in the handshake cycle, and the beat
  // leaves for the data slots or the directory memory from registers a
  // cycle later
  // ---------------------------------------------------------------------
  logic r_fire;
  logic [RD_ENTRIES-1:0] r_hit;
  logic r_beat;
  logic r_pois_prev;
  logic r_poison;
  logic r_done;
  maddr_t r_err_addr;
  logic lr_valid_r;
  logic brd_valid_r;
  logic r_done_r;
  id_t r_id_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic [1:0] r_resp_r;
  logic r_user_r;
  logic r_beat_r;
  logic r_pois_prev_r;
  maddr_t r_err_addr_r;

  assign r_fire   = i_rvalid && i_live;
  assign r_poison = i_ruser || i_rresp[1];

  for (genvar e = 0; e < RD_ENTRIES; e++) begin : g_r_cam
    assign r_hit[e] = r_fire && rd_valid_r[e] && !rd_queued_r[e] && (rd_id[e] == i_rid);
  end

  always_comb begin
    r_beat      = 1'b0;
    r_pois_prev = 1'b0;
    r_err_addr  = '0;
    for (int unsigned e = 0; e < RD_ENTRIES; e++) begin
      r_beat      = r_beat | (rd_beat_r[e] & r_hit[e]);
      r_pois_prev = r_pois_prev | (rd_pois_r[e] & r_hit[e]);
      r_err_addr  = r_err_addr | (rd_addr_r[e] & {MADDR_W{r_hit[e]}});
    end
  end

  assign r_done = (r_hit != '0) && r_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lr_valid_r  <= 1'b0;
      brd_valid_r <= 1'b0;
      r_done_r    <= 1'b0;
    end else begin
      lr_valid_r  <= (r_hit[TRACKERS-1:0] != '0);
      brd_valid_r <= (r_hit[RD_ENTRIES-1:TRACKERS] != '0);
      r_done_r    <= r_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire) begin
      r_id_r        <= i_rid;
      r_data_r      <= i_rdata;
      r_resp_r      <= i_rresp;
      r_user_r      <= i_ruser;
      r_beat_r      <= r_beat;
      r_pois_prev_r <= r_pois_prev;
      r_err_addr_r  <= r_err_addr;
    end
  end

  assign o_lr_valid  = lr_valid_r;
  assign o_lr.idx    = r_id_r[5:0];
  assign o_lr.beat   = r_beat_r;
  assign o_lr.poison = r_user_r || r_resp_r[1];
  assign o_lr.data   = r_data_r;
  assign o_brd_valid = brd_valid_r;
  assign o_brd       = o_lr;

  always_comb begin
    o_err       = '0;
    o_err.valid = r_done_r && (o_lr.poison || r_pois_prev_r);
    o_err.kind  = ERR_POISON;
    o_err.addr  = r_err_addr_r;
    o_err.info  = {5'd0, r_user_r, r_resp_r, r_id_r};
  end

  // ---------------------------------------------------------------------
  // Read table update
  // ---------------------------------------------------------------------
  for (genvar e = 0; e < RD_ENTRIES; e++) begin : g_rd
    logic set;
    logic direct;
    logic hazard;
    logic [WS_W-1:0] wait_slot;

    if (e < TRACKERS) begin : g_line
      assign set       = act_rd && (i_act.trk == TRK_W'(unsigned'(e)));
      assign direct    = ar_direct;
      assign hazard    = act_hazard;
      assign wait_slot = act_wait_slot;
    end else begin : g_block
      assign set       = br_fire && blk_alloc_vec[e-TRACKERS];
      assign direct    = 1'b0;
      assign hazard    = br_hazard;
      assign wait_slot = br_wait_slot;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_valid_r[e]  <= 1'b0;
        rd_queued_r[e] <= 1'b0;
        rd_wait_r[e]   <= 1'b0;
        rd_beat_r[e]   <= 1'b0;
        rd_pois_r[e]   <= 1'b0;
      end else if (set) begin
        rd_valid_r[e]  <= 1'b1;
        rd_queued_r[e] <= !direct;
        rd_wait_r[e]   <= hazard;
        rd_beat_r[e]   <= 1'b0;
        rd_pois_r[e]   <= 1'b0;
      end else begin
        if (pick_valid_r && pick_grant_r[e]) begin
          rd_queued_r[e] <= 1'b0;
        end
        if (i_b_valid && rd_wait_r[e] && (rd_wait_slot_r[e] == i_b_slot)) begin
          rd_wait_r[e] <= 1'b0;
        end
        if (r_hit[e]) begin
          rd_beat_r[e] <= !rd_beat_r[e];
          rd_pois_r[e] <= rd_pois_r[e] || r_poison;
          if (rd_beat_r[e]) begin
            rd_valid_r[e] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (set) begin
        rd_wait_slot_r[e] <= wait_slot;
        if (e < TRACKERS) begin
          rd_addr_r[e] <= i_act.addr;
        end else begin
          rd_addr_r[e] <= br_maddr;
        end
      end
    end
  end

  for (genvar b = 0; b < BLK_SLOTS; b++) begin : g_blk_idx
    always_ff @(posedge i_clk) begin
      if (br_fire && blk_alloc_vec[b]) begin
        blk_idx_r[b] <= i_br_idx;
      end
    end
  end

  // Reads from AR load to the last beat. The AR load decides late, so it
  // only selects between counts that are ready early.
  logic [RCNT_W-1:0] out_cnt_up;
  logic [RCNT_W-1:0] out_cnt_down;

  assign out_cnt_up   = r_done ? rd_out_cnt_r : rd_out_cnt_r + 1'b1;
  assign out_cnt_down = r_done ? rd_out_cnt_r - 1'b1 : rd_out_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_cnt_r <= '0;
    end else begin
      rd_out_cnt_r <= (ar_direct || ar_take) ? out_cnt_up : out_cnt_down;
    end
  end

  // Fields of the decision that this unit does not use
  logic unused_rd;
  assign unused_rd = ^{i_act, i_rlast, i_br_addr[5:0], blk_alloc, unused_blk_above,
                       unused_above_idx, unused_any_idx, mask_above, mask_any};

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_arid
  ) && $stable(
      o_araddr
  ));
  a_reads_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_out_cnt_r <= RCNT_W'(AXI_READS));
  a_one_read_per_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    act_rd |-> (32'(i_act.trk) < TRACKERS) && !rd_valid_r[RE_W'(i_act.trk)]);
  a_r_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> $onehot(r_hit));
  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (r_hit != '0) |-> (i_rlast == r_beat));
  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_load |-> $onehot(
      ar_grant
  ) && ((ar_grant & ar_cand) == ar_grant));
  a_pick_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid_r |-> $onehot(
      pick_grant_r
  ) && ((pick_grant_r & rd_valid_r) == pick_grant_r));
  a_pick_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_load |-> (ar_grant & pick_grant_r) == '0);
  a_pick_dequeued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid_r |=> ($past(
      pick_grant_r
  ) & rd_queued_r) == '0);
  a_pick_no_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (r_hit & pick_grant_r) == '0);
`endif

endmodule
