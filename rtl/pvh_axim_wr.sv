// Write side of the memory master. Line writes from the data slots and
// directory-block writes are pushed into a write-data FIFO of four entries,
// and each push also takes a write slot, which it holds until its B. The
// push only needs room, which a registered ready gives to one writer a
// cycle, so a write is accepted at once even behind an older access to its
// address. Each entry then waits in the FIFO until the older writes to its
// address have their B and the older reads their last beat, and AW and W
// leave in push order. B responses of one ID return in order, so each slot
// links to the previous slot of its ID.
module pvh_axim_wr
  import pvh_pkg::*;
#(
    parameter int unsigned AXI_WRITES = FULL_AXI_WRITES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live,

    // Line writes from the data slots
    input  logic     i_lw_valid,
    output logic     o_lw_ready,
    input  line_wr_t i_lw,

    // Directory block writes
    input  logic                          i_bw_valid,
    output logic                          o_bw_ready,
    input  axi_addr_t                     i_bw_addr,
    input  logic       [             5:0] i_bw_idx,
    input  logic       [BEATS*STRB_W-1:0] i_bw_strb,
    input  dir_block_t                    i_bw_data,
    output logic                          o_bw_done_valid,
    output logic       [             5:0] o_bw_done_idx,

    // Same-address checks for the read side
    input  logic [        AXI_ADDR_W-7:0] i_act_maddr,
    input  logic [        AXI_ADDR_W-7:0] i_br_maddr,
    output logic                          o_act_ws_hit,
    output logic [$clog2(AXI_WRITES)-1:0] o_act_ws_slot,
    output logic                          o_br_ws_hit,
    output logic [$clog2(AXI_WRITES)-1:0] o_br_ws_slot,
    output logic                          o_wr_fire,
    output logic [        AXI_ADDR_W-7:0] o_wr_maddr,
    output logic [$clog2(AXI_WRITES)-1:0] o_ws_alloc,
    output logic [        AXI_ADDR_W-7:0] o_chk_maddr,
    input  logic                          i_chk_rd_hit,
    output logic                          o_b_valid,
    output logic [$clog2(AXI_WRITES)-1:0] o_b_slot,

    // AXI4 AW, W and B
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
    input  logic      [  AXI_ID_W-1:0] i_bid,
    input  logic      [           1:0] i_bresp,

    // Failed write, a cycle after its B
    output err_evt_t o_err
);

  localparam int unsigned WS_W = $clog2(AXI_WRITES);
  localparam int unsigned WBUF = 4;
  localparam int unsigned WB_W = 2;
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

  // Write slots, held from the push to B. The addresses stay in flops
  // because every read compares against all of them at once. The newest
  // write to an address is the one that later accesses to it wait for.
  logic [AXI_WRITES-1:0] ws_valid_r;
  logic [AXI_WRITES-1:0] ws_tail_r;
  logic [AXI_WRITES-1:0] ws_newest_r;
  logic [AXI_WRITES-1:0] ws_pred_r;
  logic [WS_W-1:0] ws_pred_slot_r[AXI_WRITES];
  id_t ws_id_r[AXI_WRITES];
  maddr_t ws_addr_r[AXI_WRITES];

  // Write-data FIFO, 2,512 bits in flops. An entry is cleared to go once
  // the older accesses to its address are done, and AW and W follow.
  wbuf_t wb_r[WBUF];
  logic [WBUF-1:0] wb_valid_r;
  logic [WBUF-1:0] wb_wait_r;
  logic [WS_W-1:0] wb_wait_slot_r[WBUF];
  logic [WBUF-1:0] wb_go_r;
  logic [WBUF-1:0] wb_aw_r;
  logic [WBUF-1:0] wb_w_r;
  logic [WB_W-1:0] wb_tail_r;
  logic [WB_W-1:0] wb_head_r;
  logic [WB_W-1:0] wb_go_ptr_r;
  logic [WB_W-1:0] wb_aw_ptr_r;
  logic [WB_W-1:0] wb_w_ptr_r;
  logic wb_w_beat_r;
  logic [WB_W:0] wb_cnt_r;

  // AXI output registers
  logic awvalid_r;
  id_t awid_r;
  maddr_t awaddr_r;
  logic wvalid_r;
  logic [AXI_DATA_W-1:0] wdata_r;
  logic [AXI_STRB_W-1:0] wstrb_r;
  logic wlast_r;
  logic wuser_r;

  // ---------------------------------------------------------------------
  // B stage: the slot looked up at the handshake is released a cycle later
  // ---------------------------------------------------------------------
  logic b_valid_r;
  logic [WS_W-1:0] b_slot_r;
  id_t b_id_r;
  logic [1:0] b_resp_r;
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
        b_hit_slot = b_hit_slot | WS_W'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_bvalid && i_live && (b_hit != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bvalid && i_live) begin
      b_slot_r <= b_hit_slot;
      b_id_r   <= i_bid;
      b_resp_r <= i_bresp;
    end
  end

  assign o_b_valid       = b_valid_r;
  assign o_b_slot        = b_slot_r;
  assign o_bw_done_valid = b_valid_r && (b_id_r[AXI_ID_W-1-:2] == KIND_BLOCK);
  assign o_bw_done_idx   = b_id_r[5:0];

  always_comb begin
    o_err       = '0;
    o_err.valid = b_valid_r && b_resp_r[1];
    o_err.kind  = ERR_MEMORY;
    o_err.addr  = ws_addr_r[b_slot_r];
    o_err.info  = {6'd0, b_resp_r, b_id_r};
  end

  // ---------------------------------------------------------------------
  // Push: the writer that holds the registered ready is taken with no
  // further check
  // ---------------------------------------------------------------------
  logic lw_ready_r;
  logic bw_ready_r;
  logic prefer_bw_r;
  logic lw_fire;
  logic bw_fire;
  logic wr_fire;
  maddr_t wr_maddr;
  id_t wr_id;
  logic ws_avail;
  logic [AXI_WRITES-1:0] ws_alloc_vec;
  logic [AXI_WRITES-1:0] ws_above;
  logic [WS_W-1:0] ws_alloc;
  logic [AXI_WRITES-1:0] wr_pred_hit;
  logic [WS_W-1:0] wr_pred_slot;
  logic [AXI_WRITES-1:0] wr_older_hit;
  logic [WS_W-1:0] wr_older_slot;

  assign lw_fire  = i_lw_valid && lw_ready_r;
  assign bw_fire  = i_bw_valid && bw_ready_r;
  assign wr_fire  = lw_fire || bw_fire;
  assign wr_maddr = bw_ready_r ? i_bw_addr[AXI_ADDR_W-1:6] : i_lw.addr[AXI_ADDR_W-1:6];
  assign wr_id    = bw_ready_r ? {KIND_BLOCK, i_bw_idx} : {KIND_LINE, i_lw.trk};

  pvh_axim_first #(
      .N(AXI_WRITES)
  ) u_ws_free (
      .i_vec   (~ws_valid_r),
      .o_onehot(ws_alloc_vec),
      .o_index (ws_alloc),
      .o_above (ws_above),
      .o_any   (ws_avail)
  );

  // Same-ID chain: B responses of one ID come back in order. A predecessor
  // whose B leaves in this cycle is not linked.
  always_comb begin
    wr_pred_hit  = '0;
    wr_pred_slot = '0;
    for (int unsigned s = 0; s < AXI_WRITES; s++) begin
      if (ws_valid_r[s] && ws_tail_r[s] && !ws_free[s] && (ws_id_r[s] == wr_id)) begin
        wr_pred_hit[s] = 1'b1;
        wr_pred_slot   = wr_pred_slot | WS_W'(s);
      end
    end
  end

  // The newest older write to the same address, whose B the entry waits for
  always_comb begin
    wr_older_hit  = '0;
    wr_older_slot = '0;
    for (int unsigned s = 0; s < AXI_WRITES; s++) begin
      if (ws_valid_r[s] && ws_newest_r[s] && !ws_free[s] && (ws_addr_r[s] == wr_maddr)) begin
        wr_older_hit[s] = 1'b1;
        wr_older_slot   = wr_older_slot | WS_W'(s);
      end
    end
  end

  // Room for one more push in the next cycle, in the FIFO and in the slots
  logic wb_release;
  logic [WB_W:0] wb_cnt_nxt;
  logic slot_room_nxt;
  logic room_nxt;
  logic lw_waits;
  logic bw_waits;
  logic give_bw;

  assign wb_cnt_nxt = wb_cnt_r + (WB_W + 1)'(wr_fire) - (WB_W + 1)'(wb_release);
  assign slot_room_nxt = b_valid_r || (wr_fire ? ((~ws_valid_r & ws_above) != '0) : ws_avail);
  assign room_nxt = (wb_cnt_nxt < (WB_W + 1)'(WBUF)) && slot_room_nxt;

  // The ready goes to the line writer unless a directory write waits, and
  // the two alternate while both wait
  assign lw_waits = i_lw_valid && !lw_fire;
  assign bw_waits = i_bw_valid && !bw_fire;
  assign give_bw = bw_waits && (!lw_waits || prefer_bw_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lw_ready_r  <= 1'b0;
      bw_ready_r  <= 1'b0;
      prefer_bw_r <= 1'b0;
    end else begin
      lw_ready_r <= room_nxt && !give_bw;
      bw_ready_r <= room_nxt && give_bw;
      if (lw_fire) begin
        prefer_bw_r <= 1'b1;
      end else if (bw_fire) begin
        prefer_bw_r <= 1'b0;
      end
    end
  end

  assign o_lw_ready = lw_ready_r;
  assign o_bw_ready = bw_ready_r;

  assign o_wr_fire  = wr_fire;
  assign o_wr_maddr = wr_maddr;
  assign o_ws_alloc = ws_alloc;

  for (genvar s = 0; s < AXI_WRITES; s++) begin : g_ws
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ws_valid_r[s]  <= 1'b0;
        ws_tail_r[s]   <= 1'b0;
        ws_newest_r[s] <= 1'b0;
        ws_pred_r[s]   <= 1'b0;
      end else if (wr_fire && ws_alloc_vec[s]) begin
        ws_valid_r[s]  <= 1'b1;
        ws_tail_r[s]   <= 1'b1;
        ws_newest_r[s] <= 1'b1;
        ws_pred_r[s]   <= (wr_pred_hit != '0);
      end else begin
        if (ws_free[s]) begin
          ws_valid_r[s] <= 1'b0;
        end
        if (wr_fire && wr_pred_hit[s]) begin
          ws_tail_r[s] <= 1'b0;
        end
        if (wr_fire && wr_older_hit[s]) begin
          ws_newest_r[s] <= 1'b0;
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
  // Read CAM: compared against registered slots only, so the read side
  // adds the write pushed in this cycle itself
  // ---------------------------------------------------------------------
  logic [AXI_WRITES-1:0] act_ws_match;
  logic [AXI_WRITES-1:0] br_ws_match;

  for (genvar s = 0; s < AXI_WRITES; s++) begin : g_rd_ws_cam
    assign act_ws_match[s] = ws_valid_r[s] && ws_newest_r[s] && !ws_free[s] &&
        (ws_addr_r[s] == i_act_maddr);
    assign br_ws_match[s] = ws_valid_r[s] && ws_newest_r[s] && !ws_free[s] &&
        (ws_addr_r[s] == i_br_maddr);
  end

  // One newest write per address, so the match is one-hot
  always_comb begin
    o_act_ws_slot = '0;
    o_br_ws_slot  = '0;
    for (int unsigned s = 0; s < AXI_WRITES; s++) begin
      if (act_ws_match[s]) begin
        o_act_ws_slot = o_act_ws_slot | WS_W'(s);
      end
      if (br_ws_match[s]) begin
        o_br_ws_slot = o_br_ws_slot | WS_W'(s);
      end
    end
  end

  assign o_act_ws_hit = (act_ws_match != '0);
  assign o_br_ws_hit  = (br_ws_match != '0);

  // ---------------------------------------------------------------------
  // Go check: the oldest entry not yet cleared is compared with the reads.
  // Every read that came after its push waits for its B or a later one, so
  // the read side reports only reads that wait for no write. An older read
  // that still waits for an older write keeps the entry waiting on that
  // write, whose B releases both in the same cycle. The hazards of an entry
  // only clear, so a check of the previous cycle's state is safe.
  // ---------------------------------------------------------------------
  logic go_cand;
  logic go;

  assign o_chk_maddr = wb_r[wb_go_ptr_r].addr;
  assign go_cand = wb_valid_r[wb_go_ptr_r] && !wb_go_r[wb_go_ptr_r];
  assign go = go_cand && !wb_wait_r[wb_go_ptr_r] && !i_chk_rd_hit;

  // ---------------------------------------------------------------------
  // FIFO, AW and W in push order
  // ---------------------------------------------------------------------
  logic aw_load;
  logic w_load;

  assign wb_release = wb_valid_r[wb_head_r] && wb_aw_r[wb_head_r] && wb_w_r[wb_head_r];
  assign aw_load = (!awvalid_r || i_awready) && wb_go_r[wb_aw_ptr_r] && !wb_aw_r[wb_aw_ptr_r];
  assign w_load = (!wvalid_r || i_wready) && wb_go_r[wb_w_ptr_r] && !wb_w_r[wb_w_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r  <= '0;
      wb_wait_r   <= '0;
      wb_go_r     <= '0;
      wb_aw_r     <= '0;
      wb_w_r      <= '0;
      wb_tail_r   <= '0;
      wb_head_r   <= '0;
      wb_go_ptr_r <= '0;
      wb_aw_ptr_r <= '0;
      wb_w_ptr_r  <= '0;
      wb_w_beat_r <= 1'b0;
      wb_cnt_r    <= '0;
    end else begin
      for (int unsigned e = 0; e < WBUF; e++) begin
        if (b_valid_r && (wb_wait_slot_r[e] == b_slot_r)) begin
          wb_wait_r[e] <= 1'b0;
        end
      end
      if (wb_release) begin
        wb_valid_r[wb_head_r] <= 1'b0;
        wb_go_r[wb_head_r]    <= 1'b0;
        wb_aw_r[wb_head_r]    <= 1'b0;
        wb_w_r[wb_head_r]     <= 1'b0;
        wb_head_r             <= wb_head_r + 1'b1;
      end
      if (go) begin
        wb_go_r[wb_go_ptr_r] <= 1'b1;
        wb_go_ptr_r          <= wb_go_ptr_r + 1'b1;
      end
      if (wr_fire) begin
        wb_valid_r[wb_tail_r] <= 1'b1;
        wb_wait_r[wb_tail_r]  <= (wr_older_hit != '0);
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
      wb_cnt_r <= wb_cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_fire) begin
      wb_wait_slot_r[wb_tail_r] <= wr_older_slot;
      wb_r[wb_tail_r].id        <= wr_id;
      wb_r[wb_tail_r].addr      <= wr_maddr;
      if (bw_ready_r) begin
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

  // Address bits below the line that the writers leave at zero
  logic unused_wr;
  assign unused_wr = ^{i_bw_addr[5:0], i_lw};

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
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
  a_wbuf_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_cnt_r <= (WB_W + 1)'(WBUF));
  a_wbuf_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_cnt_r == (WB_W + 1)'(unsigned'($countones(
      wb_valid_r
  ))));
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_fire |-> (wb_cnt_r < (WB_W + 1)'(WBUF)) && ws_avail && !wb_valid_r[wb_tail_r]);
  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lw_ready_r && bw_ready_r));
  a_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && i_live |-> $onehot(b_hit));
  a_one_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      act_ws_match
  ) && $onehot0(
      br_ws_match
  ) && $onehot0(
      wr_older_hit
  ));
  a_one_pred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_pred_hit));
  a_go_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((wb_go_r & ~wb_valid_r) == '0) && ((wb_aw_r & ~wb_go_r) == '0) &&
    ((wb_w_r & ~wb_go_r) == '0));

  // A write goes out on AW only when no older write to its address is
  // still without B. Slots are marked when their write leaves on AW.
  logic [WS_W-1:0] wb_slot_r[WBUF];
  logic [AXI_WRITES-1:0] ws_sent_r;
  logic [AXI_WRITES-1:0] aw_older_sent;

  always_ff @(posedge i_clk) begin
    if (wr_fire) begin
      wb_slot_r[wb_tail_r] <= ws_alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ws_sent_r <= '0;
    end else begin
      if (wr_fire) begin
        ws_sent_r[ws_alloc] <= 1'b0;
      end
      if (aw_load) begin
        ws_sent_r[wb_slot_r[wb_aw_ptr_r]] <= 1'b1;
      end
    end
  end

  for (genvar s = 0; s < AXI_WRITES; s++) begin : g_aw_older
    assign aw_older_sent[s] = ws_valid_r[s] && !ws_free[s] && ws_sent_r[s] &&
        (ws_addr_r[s] == wb_r[wb_aw_ptr_r].addr);
  end

  a_no_write_overtaken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_load |-> (aw_older_sent == '0));
  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_load |-> ws_valid_r[wb_slot_r[wb_aw_ptr_r]] &&
    (ws_addr_r[wb_slot_r[wb_aw_ptr_r]] == wb_r[wb_aw_ptr_r].addr));
`endif

endmodule
