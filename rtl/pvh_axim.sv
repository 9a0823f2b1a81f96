// Memory master. Every transfer is one 64-byte line or directory block in
// two 256-bit beats. Reads sit in a table indexed by tracker (line reads)
// or block-read slot until their last beat, writes sit in a slot table
// until their B, and a write is taken into the data buffer only when no
// older access to its 64-byte address is outstanding. A read that finds an
// older write to its address waits for that write's B. A D3 line read goes
// straight into the AR register when it is free, no queued read is ready
// and no write to the line is outstanding.
module pvh_axim
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS   = FULL_TRACKERS,
    parameter int unsigned AXI_READS  = FULL_AXI_READS,
    parameter int unsigned AXI_WRITES = FULL_AXI_WRITES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Line reads decided in D3
    input act_t i_act,

    // Line writes from the data slots
    input  logic     i_lw_valid,
    output logic     o_lw_ready,
    input  line_wr_t i_lw,

    // Line read data to the data slots
    output logic     o_lr_valid,
    output rd_beat_t o_lr,

    // Directory block reads and writes
    input  logic                          i_br_valid,
    output logic                          o_br_ready,
    input  axi_addr_t                     i_br_addr,
    input  logic       [             5:0] i_br_idx,
    output logic                          o_brd_valid,
    output rd_beat_t                      o_brd,
    input  logic                          i_bw_valid,
    output logic                          o_bw_ready,
    input  axi_addr_t                     i_bw_addr,
    input  logic       [             5:0] i_bw_idx,
    input  logic       [BEATS*STRB_W-1:0] i_bw_strb,
    input  dir_block_t                    i_bw_data,
    output logic                          o_bw_done_valid,
    output logic       [             5:0] o_bw_done_idx,

    // AXI4 master
    output logic                       o_awvalid,
    input  logic                       i_awready,
    output logic      [  AXI_ID_W-1:0] o_awid,
    output axi_addr_t                  o_awaddr,
    output logic      [           7:0] o_awlen,
    output logic      [           2:0] o_awsize,
    output logic      [           1:0] o_awburst,
    output logic                       o_wvalid,
    input  logic                       i_wready,
    output logic      [AXI_DATA_W-1:0] o_wdata,
    output logic      [AXI_STRB_W-1:0] o_wstrb,
    output logic                       o_wlast,
    output logic                       o_wuser,
    input  logic                       i_bvalid,
    output logic                       o_bready,
    input  logic      [  AXI_ID_W-1:0] i_bid,
    input  logic      [           1:0] i_bresp,
    output logic                       o_arvalid,
    input  logic                       i_arready,
    output logic      [  AXI_ID_W-1:0] o_arid,
    output axi_addr_t                  o_araddr,
    output logic      [           7:0] o_arlen,
    output logic      [           2:0] o_arsize,
    output logic      [           1:0] o_arburst,
    input  logic                       i_rvalid,
    output logic                       o_rready,
    input  logic      [  AXI_ID_W-1:0] i_rid,
    input  logic      [AXI_DATA_W-1:0] i_rdata,
    input  logic      [           1:0] i_rresp,
    input  logic                       i_rlast,
    input  logic                       i_ruser,

    output err_evt_t o_err,

    output err_cnt_t o_err_cnt
);

  // Read entries: trackers first, then block-read slots
  localparam int unsigned BLK_SLOTS = TRACKERS;
  localparam int unsigned RD_ENTRIES = TRACKERS + BLK_SLOTS;
  localparam int unsigned RE_W = $clog2(RD_ENTRIES);
  localparam int unsigned BS_W = $clog2(BLK_SLOTS);
  localparam int unsigned WS_W = $clog2(AXI_WRITES);
  localparam int unsigned RCNT_W = $clog2(AXI_READS + 1);
  localparam int unsigned WBUF = 4;
  localparam int unsigned WB_W = 2;
  localparam int unsigned ERRQ = 4;
  localparam int unsigned EQ_W = 2;
  localparam int unsigned MADDR_W = AXI_ADDR_W - 6;
  localparam logic [1:0] KIND_LINE = 2'b00;
  localparam logic [1:0] KIND_BLOCK = 2'b01;

  typedef logic [MADDR_W-1:0] maddr_t;
  typedef logic [AXI_ID_W-1:0] id_t;

  typedef struct packed {
    id_t                     id;
    maddr_t                  addr;
    logic [BEATS*STRB_W-1:0] strb;
    logic [BEATS-1:0]        poison;
    logic [BEATS*BEAT_W-1:0] data;
  } wbuf_t;

  logic ready_r;

  // Read table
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

  // Write slots, held from acceptance to B
  logic [AXI_WRITES-1:0] ws_valid_r;
  logic [AXI_WRITES-1:0] ws_tail_r;
  logic [AXI_WRITES-1:0] ws_pred_r;
  logic [WS_W-1:0] ws_pred_slot_r[AXI_WRITES];
  id_t ws_id_r[AXI_WRITES];
  maddr_t ws_addr_r[AXI_WRITES];

  // Write data buffer
  wbuf_t wb_r[WBUF];
  logic [WBUF-1:0] wb_valid_r;
  logic [WBUF-1:0] wb_aw_r;
  logic [WBUF-1:0] wb_w_r;
  logic [WB_W-1:0] wb_tail_r;
  logic [WB_W-1:0] wb_head_r;
  logic [WB_W-1:0] wb_aw_ptr_r;
  logic [WB_W-1:0] wb_w_ptr_r;
  logic wb_w_beat_r;
  logic [WB_W:0] wb_cnt_r;

  // AXI output registers
  logic arvalid_r;
  id_t arid_r;
  maddr_t araddr_r;
  logic awvalid_r;
  id_t awid_r;
  maddr_t awaddr_r;
  logic wvalid_r;
  logic [AXI_DATA_W-1:0] wdata_r;
  logic [AXI_STRB_W-1:0] wstrb_r;
  logic wlast_r;
  logic wuser_r;

  // Response stages
  logic r_valid_r;
  id_t r_id_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic [1:0] r_resp_r;
  logic r_user_r;
  logic r_last_r;
  logic b_valid_r;
  logic [WS_W-1:0] b_slot_r;
  id_t b_id_r;
  logic [1:0] b_resp_r;

  // Error queue
  err_evt_t errq_r[ERRQ];
  logic [EQ_W-1:0] errq_head_r;
  logic [EQ_W:0] errq_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_rready = ready_r;
  assign o_bready = ready_r;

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
  // B stage: the slot looked up at the handshake is released a cycle later
  // ---------------------------------------------------------------------
  logic [AXI_WRITES-1:0] ws_free;
  logic [AXI_WRITES-1:0] b_hit;
  logic [WS_W-1:0] b_hit_slot;

  always_comb begin
    ws_free = '0;
    if (b_valid_r) begin
      ws_free[b_slot_r] = 1'b1;
    end
  end

  // Oldest outstanding write of the ID: no predecessor, or the predecessor
  // leaves in this cycle
  always_comb begin
    b_hit = '0;
    b_hit_slot = '0;
    for (int unsigned s = 0; s < AXI_WRITES; s++) begin
      if (ws_valid_r[s] && !ws_free[s] && (ws_id_r[s] == i_bid) &&
          (!ws_pred_r[s] || (b_valid_r && (ws_pred_slot_r[s] == b_slot_r)))) begin
        b_hit[s]   = 1'b1;
        b_hit_slot = WS_W'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_bvalid && ready_r && (b_hit != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bvalid && ready_r) begin
      b_slot_r <= b_hit_slot;
      b_id_r   <= i_bid;
      b_resp_r <= i_bresp;
    end
  end

  assign o_bw_done_valid = b_valid_r && (b_id_r[AXI_ID_W-1-:2] == KIND_BLOCK);
  assign o_bw_done_idx   = b_id_r[5:0];

  // ---------------------------------------------------------------------
  // Write acceptance
  // ---------------------------------------------------------------------
  logic sel_bw;
  logic prefer_bw_r;
  maddr_t wr_maddr;
  id_t wr_id;
  logic [RD_ENTRIES-1:0] wr_rd_match;
  logic [AXI_WRITES-1:0] wr_ws_match;
  logic wr_hazard;
  logic ws_avail;
  logic [AXI_WRITES-1:0] ws_alloc_vec;
  logic [WS_W-1:0] ws_alloc;
  logic wr_ok;
  logic wr_fire;
  logic [AXI_WRITES-1:0] wr_pred_hit;
  logic [WS_W-1:0] wr_pred_slot;

  assign sel_bw   = i_bw_valid && (!i_lw_valid || prefer_bw_r);
  assign wr_maddr = sel_bw ? i_bw_addr[AXI_ADDR_W-1:6] : i_lw.addr[AXI_ADDR_W-1:6];
  assign wr_id    = sel_bw ? {KIND_BLOCK, i_bw_idx} : {KIND_LINE, i_lw.trk};

  for (genvar e = 0; e < RD_ENTRIES; e++) begin : g_wr_rd_cam
    assign wr_rd_match[e] = rd_valid_r[e] && (rd_maddr[e] == wr_maddr);
  end

  for (genvar s = 0; s < AXI_WRITES; s++) begin : g_wr_ws_cam
    assign wr_ws_match[s] = ws_valid_r[s] && (ws_addr_r[s] == wr_maddr);
  end

  assign wr_hazard = (wr_rd_match != '0) || (wr_ws_match != '0);

  // Lowest free slot
  assign ws_alloc_vec = ~ws_valid_r & (ws_valid_r + 1'b1);
  assign ws_avail = (ws_alloc_vec != '0);

  always_comb begin
    ws_alloc = '0;
    for (int unsigned s = 0; s < AXI_WRITES; s++) begin
      if (ws_alloc_vec[s]) begin
        ws_alloc = ws_alloc | WS_W'(s);
      end
    end
  end

  assign wr_ok      = ready_r && (wb_cnt_r < (WB_W + 1)'(WBUF)) && ws_avail && !wr_hazard;
  assign o_lw_ready = wr_ok && !sel_bw;
  assign o_bw_ready = wr_ok && sel_bw;
  assign wr_fire    = (i_lw_valid || i_bw_valid) && wr_ok;

  // Same-ID chain: B responses of one ID come back in order
  always_comb begin
    wr_pred_hit  = '0;
    wr_pred_slot = '0;
    for (int unsigned s = 0; s < AXI_WRITES; s++) begin
      if (ws_valid_r[s] && ws_tail_r[s] && !ws_free[s] && (ws_id_r[s] == wr_id)) begin
        wr_pred_hit[s] = 1'b1;
        wr_pred_slot   = WS_W'(s);
      end
    end
  end

  // Alternate between the two writers while both wait
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_bw_r <= 1'b0;
    end else if (i_lw_valid && i_bw_valid) begin
      prefer_bw_r <= !sel_bw;
    end
  end

  for (genvar s = 0; s < AXI_WRITES; s++) begin : g_ws
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ws_valid_r[s] <= 1'b0;
        ws_tail_r[s]  <= 1'b0;
        ws_pred_r[s]  <= 1'b0;
      end else if (wr_fire && ws_alloc_vec[s]) begin
        ws_valid_r[s] <= 1'b1;
        ws_tail_r[s]  <= 1'b1;
        ws_pred_r[s]  <= (wr_pred_hit != '0);
      end else begin
        if (ws_free[s]) begin
          ws_valid_r[s] <= 1'b0;
        end
        if (wr_fire && wr_pred_hit[s]) begin
          ws_tail_r[s] <= 1'b0;
        end
        if (b_valid_r && ws_pred_r[s] && (ws_pred_slot_r[s] == b_slot_r)) begin
          ws_pred_r[s] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (wr_fire && ws_alloc_vec[s]) begin
        ws_id_r[s]        <= wr_id;
        ws_addr_r[s]      <= wr_maddr;
        ws_pred_slot_r[s] <= wr_pred_slot;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Write buffer, AW and W in acceptance order
  // ---------------------------------------------------------------------
  logic wb_release;
  logic aw_load;
  logic w_load;

  assign wb_release = wb_valid_r[wb_head_r] && wb_aw_r[wb_head_r] && wb_w_r[wb_head_r];
  assign aw_load = (!awvalid_r || i_awready) && wb_valid_r[wb_aw_ptr_r] && !wb_aw_r[wb_aw_ptr_r];
  assign w_load = (!wvalid_r || i_wready) && wb_valid_r[wb_w_ptr_r] && !wb_w_r[wb_w_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r  <= '0;
      wb_aw_r     <= '0;
      wb_w_r      <= '0;
      wb_tail_r   <= '0;
      wb_head_r   <= '0;
      wb_aw_ptr_r <= '0;
      wb_w_ptr_r  <= '0;
      wb_w_beat_r <= 1'b0;
      wb_cnt_r    <= '0;
    end else begin
      if (wb_release) begin
        wb_valid_r[wb_head_r] <= 1'b0;
        wb_head_r             <= wb_head_r + 1'b1;
      end
      if (wr_fire) begin
        wb_valid_r[wb_tail_r] <= 1'b1;
        wb_aw_r[wb_tail_r]    <= 1'b0;
        wb_w_r[wb_tail_r]     <= 1'b0;
        wb_tail_r             <= wb_tail_r + 1'b1;
      end
      if (aw_load) begin
        wb_aw_r[wb_aw_ptr_r] <= 1'b1;
        wb_aw_ptr_r          <= wb_aw_ptr_r + 1'b1;
      end
      if (w_load) begin
        wb_w_beat_r <= !wb_w_beat_r;
        if (wb_w_beat_r) begin
          wb_w_r[wb_w_ptr_r] <= 1'b1;
          wb_w_ptr_r         <= wb_w_ptr_r + 1'b1;
        end
      end
      wb_cnt_r <= wb_cnt_r + (WB_W + 1)'(wr_fire) - (WB_W + 1)'(wb_release);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_fire) begin
      wb_r[wb_tail_r].id   <= wr_id;
      wb_r[wb_tail_r].addr <= wr_maddr;
      if (sel_bw) begin
        wb_r[wb_tail_r].strb   <= i_bw_strb;
        wb_r[wb_tail_r].poison <= '0;
        wb_r[wb_tail_r].data   <= i_bw_data;
      end else begin
        wb_r[wb_tail_r].strb   <= i_lw.strb;
        wb_r[wb_tail_r].poison <= i_lw.poison;
        wb_r[wb_tail_r].data   <= i_lw.data;
      end
    end
  end

  // AW and W registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      wvalid_r  <= 1'b0;
    end else begin
      if (aw_load) begin
        awvalid_r <= 1'b1;
      end else if (i_awready) begin
        awvalid_r <= 1'b0;
      end
      if (w_load) begin
        wvalid_r <= 1'b1;
      end else if (i_wready) begin
        wvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      awid_r   <= wb_r[wb_aw_ptr_r].id;
      awaddr_r <= wb_r[wb_aw_ptr_r].addr;
    end
    if (w_load) begin
      wdata_r <= wb_w_beat_r ? wb_r[wb_w_ptr_r].data[BEAT_W+:BEAT_W] :
          wb_r[wb_w_ptr_r].data[0+:BEAT_W];
      wstrb_r <= wb_w_beat_r ? wb_r[wb_w_ptr_r].strb[STRB_W+:STRB_W] :
          wb_r[wb_w_ptr_r].strb[0+:STRB_W];
      wuser_r <= wb_r[wb_w_ptr_r].poison[wb_w_beat_r];
      wlast_r <= wb_w_beat_r;
    end
  end

  assign o_awvalid = awvalid_r;
  assign o_awid    = awid_r;
  assign o_awaddr  = {awaddr_r, 6'd0};
  assign o_awlen   = 8'd1;
  assign o_awsize  = AXI_SIZE_32B;
  assign o_awburst = AXI_BURST_INCR;
  assign o_wvalid  = wvalid_r;
  assign o_wdata   = wdata_r;
  assign o_wstrb   = wstrb_r;
  assign o_wlast   = wlast_r;
  assign o_wuser   = wuser_r;

  // ---------------------------------------------------------------------
  // Read intake
  // ---------------------------------------------------------------------
  logic act_rd;
  maddr_t act_maddr;
  logic [AXI_WRITES-1:0] act_ws_match;
  logic act_same_wr;
  logic act_hazard;
  logic [WS_W-1:0] act_wait_slot;
  logic br_fire;
  maddr_t br_maddr;
  logic [AXI_WRITES-1:0] br_ws_match;
  logic br_same_wr;
  logic br_hazard;
  logic [WS_W-1:0] br_wait_slot;
  logic [BLK_SLOTS-1:0] blk_valid;
  logic [BLK_SLOTS-1:0] blk_alloc_vec;
  logic blk_avail;
  logic [BS_W-1:0] blk_alloc;
  logic blk_dup;

  assign act_rd    = i_act.valid && i_act.mem_rd;
  assign act_maddr = maddr_t'(i_act.addr[LINE_W-1:HASH_W]);
  assign br_maddr  = i_br_addr[AXI_ADDR_W-1:6];

  // Compared against registered slots only; a write taken in this cycle
  // counts as older than a read arriving in this cycle.
  for (genvar s = 0; s < AXI_WRITES; s++) begin : g_rd_ws_cam
    assign act_ws_match[s] = ws_valid_r[s] && !ws_free[s] && (ws_addr_r[s] == act_maddr);
    assign br_ws_match[s]  = ws_valid_r[s] && !ws_free[s] && (ws_addr_r[s] == br_maddr);
  end

  assign act_same_wr = wr_fire && (wr_maddr == act_maddr);
  assign br_same_wr  = wr_fire && (wr_maddr == br_maddr);
  assign act_hazard  = (act_ws_match != '0) || act_same_wr;
  assign br_hazard   = (br_ws_match != '0) || br_same_wr;

  // At most one outstanding write per address, so the match is one-hot
  always_comb begin
    act_wait_slot = ws_alloc;
    br_wait_slot  = ws_alloc;
    for (int unsigned s = 0; s < AXI_WRITES; s++) begin
      if (act_ws_match[s]) begin
        act_wait_slot = WS_W'(s);
      end
      if (br_ws_match[s]) begin
        br_wait_slot = WS_W'(s);
      end
    end
  end

  // Block-read slot, one outstanding read per block index
  assign blk_valid = rd_valid_r[RD_ENTRIES-1:TRACKERS];
  assign blk_alloc_vec = ~blk_valid & (blk_valid + 1'b1);
  assign blk_avail = (blk_alloc_vec != '0);

  always_comb begin
    blk_alloc = '0;
    blk_dup   = 1'b0;
    for (int unsigned b = 0; b < BLK_SLOTS; b++) begin
      if (blk_alloc_vec[b]) begin
        blk_alloc = blk_alloc | BS_W'(b);
      end
      if (blk_valid[b] && (blk_idx_r[b] == i_br_idx)) begin
        blk_dup = 1'b1;
      end
    end
  end

  assign o_br_ready = ready_r && blk_avail && !blk_dup;
  assign br_fire    = i_br_valid && o_br_ready;

  // ---------------------------------------------------------------------
  // AR: direct load from D3 or the oldest-first pick among queued reads
  // ---------------------------------------------------------------------
  logic [RD_ENTRIES-1:0] ar_cand;
  logic ar_cand_any;
  logic [RD_ENTRIES-1:0] ar_grant;
  logic [RE_W-1:0] ar_grant_idx;
  logic ar_free;
  logic rd_cap_ok;
  logic ar_direct;
  logic ar_pick;

  assign ar_cand   = rd_queued_r & ~rd_wait_r;
  assign ar_free   = !arvalid_r || i_arready;
  assign rd_cap_ok = (rd_out_cnt_r < RCNT_W'(AXI_READS));
  assign ar_direct = act_rd && ar_free && rd_cap_ok && !ar_cand_any && !act_hazard;
  assign ar_pick   = ar_free && rd_cap_ok && ar_cand_any;

  pvh_arb_rr #(
      .N(RD_ENTRIES)
  ) u_ar_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (ar_cand),
      .i_advance(ar_pick),
      .o_grant  (ar_grant),
      .o_index  (ar_grant_idx),
      .o_valid  (ar_cand_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
    end else if (ar_direct || ar_pick) begin
      arvalid_r <= 1'b1;
    end else if (i_arready) begin
      arvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_direct) begin
      arid_r   <= {KIND_LINE, i_act.trk};
      araddr_r <= act_maddr;
    end else if (ar_pick) begin
      arid_r   <= rd_id[ar_grant_idx];
      araddr_r <= rd_maddr[ar_grant_idx];
    end
  end

  assign o_arvalid = arvalid_r;
  assign o_arid    = arid_r;
  assign o_araddr  = {araddr_r, 6'd0};
  assign o_arlen   = 8'd1;
  assign o_arsize  = AXI_SIZE_32B;
  assign o_arburst = AXI_BURST_INCR;

  // ---------------------------------------------------------------------
  // R stage: beats are routed by ID a cycle after the handshake
  // ---------------------------------------------------------------------
  logic [RD_ENTRIES-1:0] r_hit;
  logic r_beat;
  logic r_pois_prev;
  logic r_poison;
  logic r_done;
  logic r_err;
  maddr_t r_err_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_rvalid && ready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid && ready_r) begin
      r_id_r   <= i_rid;
      r_data_r <= i_rdata;
      r_resp_r <= i_rresp;
      r_user_r <= i_ruser;
      r_last_r <= i_rlast;
    end
  end

  for (genvar e = 0; e < RD_ENTRIES; e++) begin : g_r_cam
    assign r_hit[e] = r_valid_r && rd_valid_r[e] && !rd_queued_r[e] && (rd_id[e] == r_id_r);
  end

  always_comb begin
    r_beat = 1'b0;
    r_pois_prev = 1'b0;
    r_err_addr = '0;
    for (int unsigned e = 0; e < RD_ENTRIES; e++) begin
      if (r_hit[e]) begin
        r_beat = rd_beat_r[e];
        r_pois_prev = rd_pois_r[e];
        r_err_addr = rd_addr_r[e];
      end
    end
  end

  assign r_poison = r_user_r || r_resp_r[1];
  assign r_done = (r_hit != '0) && r_beat;
  assign r_err = r_done && (r_poison || r_pois_prev);

  assign o_lr_valid = (r_hit[TRACKERS-1:0] != '0);
  assign o_lr.idx = r_id_r[5:0];
  assign o_lr.beat = r_beat;
  assign o_lr.poison = r_poison;
  assign o_lr.data = r_data_r;
  assign o_brd_valid = (r_hit[RD_ENTRIES-1:TRACKERS] != '0);
  assign o_brd = o_lr;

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
        if (ar_pick && ar_grant[e]) begin
          rd_queued_r[e] <= 1'b0;
        end
        if (b_valid_r && rd_wait_r[e] && (rd_wait_slot_r[e] == b_slot_r)) begin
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

  // Reads from AR load to the last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_cnt_r <= '0;
    end else begin
      rd_out_cnt_r <= rd_out_cnt_r + RCNT_W'(ar_direct || ar_pick) - RCNT_W'(r_done);
    end
  end

  // ---------------------------------------------------------------------
  // Error events: poisoned reads and failed writes, one out a cycle
  // ---------------------------------------------------------------------
  err_evt_t r_evt;
  err_evt_t b_evt;
  logic b_err;
  logic [EQ_W-1:0] errq_tail;

  assign b_err = b_valid_r && b_resp_r[1];

  always_comb begin
    r_evt       = '0;
    r_evt.valid = r_err;
    r_evt.kind  = ERR_POISON;
    r_evt.addr  = r_err_addr;
    r_evt.info  = {5'd0, r_user_r, r_resp_r, r_id_r};
    b_evt       = '0;
    b_evt.valid = b_err;
    b_evt.kind  = ERR_MEMORY;
    b_evt.addr  = ws_addr_r[b_slot_r];
    b_evt.info  = {6'd0, b_resp_r, b_id_r};
  end

  assign errq_tail = errq_head_r + errq_cnt_r[EQ_W-1:0];

  // A burst that overruns the queue loses its newest events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      errq_head_r <= '0;
      errq_cnt_r  <= '0;
    end else begin
      logic [EQ_W:0] count;
      count = errq_cnt_r;
      if (count != '0) begin
        errq_head_r <= errq_head_r + 1'b1;
        count = count - 1'b1;
      end
      if (r_err && (count < (EQ_W + 1)'(ERRQ))) begin
        count = count + 1'b1;
      end
      if (b_err && (count < (EQ_W + 1)'(ERRQ))) begin
        count = count + 1'b1;
      end
      errq_cnt_r <= count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_err) begin
      errq_r[errq_tail] <= r_evt;
    end
    if (b_err) begin
      errq_r[errq_tail+EQ_W'(r_err)] <= b_evt;
    end
  end

  always_comb begin
    o_err = errq_r[errq_head_r];
    o_err.valid = (errq_cnt_r != '0);
  end

  // Fields of the decision that this unit does not use
  logic unused_act;
  assign unused_act = ^{i_act, r_last_r, i_br_addr[5:0], i_bw_addr[5:0]};

  assign o_err_cnt = err_count_one(o_err.valid, o_err.kind);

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
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awid
  ) && $stable(
      o_awaddr
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  ) && $stable(
      o_wlast
  ) && $stable(
      o_wuser
  ));
  a_reads_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_out_cnt_r <= RCNT_W'(AXI_READS));
  a_wbuf_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_cnt_r <= (WB_W + 1)'(WBUF));
  a_one_read_per_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    act_rd |-> (32'(i_act.trk) < TRACKERS) && !rd_valid_r[RE_W'(i_act.trk)]);
  a_r_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> $onehot(r_hit));
  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (r_hit != '0) |-> (r_last_r == r_beat));
  a_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && ready_r |-> $onehot(b_hit));
  a_one_write_per_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(act_ws_match));
  a_wait_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    act_rd && act_hazard && (act_ws_match == '0) |-> act_same_wr);
`endif

endmodule
