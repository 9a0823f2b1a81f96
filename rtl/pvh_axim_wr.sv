// Write side of the memory master. Line writes from the data slots and
// directory-block writes take turns; a write is taken only when no older
// read or write to its 64-byte address is outstanding. The offered write is
// checked against the tables in one cycle and taken on the registered result
// in the next. It then holds a write slot until its B, and its data waits in
// a small buffer from which AW and W leave in acceptance order. B responses
// of one ID return in order, so each slot links to the previous slot of its
// ID.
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
    output logic                          o_wr_offer,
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

  // Write slots, held from acceptance to B. The addresses stay in flops
  // because every read compares against all of them at once.
  logic [AXI_WRITES-1:0] ws_valid_r;
  logic [AXI_WRITES-1:0] ws_tail_r;
  logic [AXI_WRITES-1:0] ws_pred_r;
  logic [WS_W-1:0] ws_pred_slot_r[AXI_WRITES];
  id_t ws_id_r[AXI_WRITES];
  maddr_t ws_addr_r[AXI_WRITES];

  // Write data buffer, 2,512 bits in flops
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
  // Check stage: the offered write against both tables and the accesses
  // that join them in this cycle
  // ---------------------------------------------------------------------
  logic chk_offer;
  logic chk_sel_bw;
  logic prefer_bw_r;
  maddr_t chk_maddr;
  id_t chk_id;
  logic [AXI_WRITES-1:0] chk_ws_match;
  logic chk_hazard;
  logic [AXI_WRITES-1:0] chk_pred_hit;
  logic [WS_W-1:0] chk_pred_slot;
  logic chk_valid_r;
  logic chk_bw_r;
  logic chk_hazard_r;
  logic [AXI_WRITES-1:0] chk_pred_hit_r;
  logic [WS_W-1:0] chk_pred_slot_r;
  logic wr_fire;
  maddr_t wr_maddr;

  assign chk_offer  = i_lw_valid || i_bw_valid;
  assign chk_sel_bw = i_bw_valid && (!i_lw_valid || prefer_bw_r);
  assign chk_maddr  = chk_sel_bw ? i_bw_addr[AXI_ADDR_W-1:6] : i_lw.addr[AXI_ADDR_W-1:6];
  assign chk_id     = chk_sel_bw ? {KIND_BLOCK, i_bw_idx} : {KIND_LINE, i_lw.trk};
  assign o_chk_maddr = chk_maddr;

  for (genvar s = 0; s < AXI_WRITES; s++) begin : g_chk_ws_cam
    assign chk_ws_match[s] = ws_valid_r[s] && (ws_addr_r[s] == chk_maddr);
  end

  // A slot that leaves in this cycle still counts; the hazard then clears a
  // cycle later than it could.
  assign chk_hazard = i_chk_rd_hit || (chk_ws_match != '0) || (wr_fire && (wr_maddr == chk_maddr));

  // Same-ID chain: B responses of one ID come back in order. The two writers
  // use different IDs, so no write taken in between can join the chain.
  always_comb begin
    chk_pred_hit  = '0;
    chk_pred_slot = '0;
    for (int unsigned s = 0; s < AXI_WRITES; s++) begin
      if (ws_valid_r[s] && ws_tail_r[s] && !ws_free[s] && (ws_id_r[s] == chk_id)) begin
        chk_pred_hit[s] = 1'b1;
        chk_pred_slot   = chk_pred_slot | WS_W'(s);
      end
    end
  end

  // Alternate between the two writers while both wait
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_bw_r <= 1'b0;
    end else if (i_lw_valid && i_bw_valid) begin
      prefer_bw_r <= !chk_sel_bw;
    end
  end

  // A check of the write taken in this cycle is void
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= 1'b0;
    end else begin
      chk_valid_r <= chk_offer && !(wr_fire && (chk_sel_bw == chk_bw_r));
    end
  end

  always_ff @(posedge i_clk) begin
    chk_bw_r        <= chk_sel_bw;
    chk_hazard_r    <= chk_hazard;
    chk_pred_hit_r  <= chk_pred_hit;
    chk_pred_slot_r <= chk_pred_slot;
  end

  // ---------------------------------------------------------------------
  // Write acceptance on the registered check
  // ---------------------------------------------------------------------
  logic wr_offer;
  id_t wr_id;
  logic ws_avail;
  logic [AXI_WRITES-1:0] ws_alloc_vec;
  logic [AXI_WRITES-1:0] unused_ws_above;
  logic [WS_W-1:0] ws_alloc;
  logic wr_ok;
  logic [AXI_WRITES-1:0] wr_pred_hit;
  logic [WS_W-1:0] wr_pred_slot;

  assign wr_offer = chk_valid_r && (chk_bw_r ? i_bw_valid : i_lw_valid);
  assign wr_maddr = chk_bw_r ? i_bw_addr[AXI_ADDR_W-1:6] : i_lw.addr[AXI_ADDR_W-1:6];
  assign wr_id    = chk_bw_r ? {KIND_BLOCK, i_bw_idx} : {KIND_LINE, i_lw.trk};

  pvh_axim_first #(
      .N(AXI_WRITES)
  ) u_ws_free (
      .i_vec   (~ws_valid_r),
      .o_onehot(ws_alloc_vec),
      .o_index (ws_alloc),
      .o_above (unused_ws_above),
      .o_any   (ws_avail)
  );

  assign wr_ok = i_live && chk_valid_r && !chk_hazard_r && (wb_cnt_r < (WB_W + 1)'(WBUF)) &&
      ws_avail;
  assign o_lw_ready = wr_ok && !chk_bw_r;
  assign o_bw_ready = wr_ok && chk_bw_r;
  assign wr_fire = wr_ok && wr_offer;

  // The predecessor found by the check may leave in this cycle
  assign wr_pred_hit  = chk_pred_hit_r & ~ws_free;
  assign wr_pred_slot = chk_pred_slot_r;

  assign o_wr_offer = wr_offer;
  assign o_wr_fire  = wr_fire;
  assign o_wr_maddr = wr_maddr;
  assign o_ws_alloc = ws_alloc;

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
  // Read CAM: compared against registered slots only, so the read side
  // adds the write taken in this cycle itself
  // ---------------------------------------------------------------------
  logic [AXI_WRITES-1:0] act_ws_match;
  logic [AXI_WRITES-1:0] br_ws_match;

  for (genvar s = 0; s < AXI_WRITES; s++) begin : g_rd_ws_cam
    assign act_ws_match[s] = ws_valid_r[s] && !ws_free[s] && (ws_addr_r[s] == i_act_maddr);
    assign br_ws_match[s]  = ws_valid_r[s] && !ws_free[s] && (ws_addr_r[s] == i_br_maddr);
  end

  // At most one outstanding write per address, so the match is one-hot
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
      if (chk_bw_r) begin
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
  assign unused_wr = ^{i_bw_addr[5:0], i_lw, unused_ws_above};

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
  a_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && i_live |-> $onehot(b_hit));
  a_one_write_per_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(act_ws_match) && $onehot0(br_ws_match));
  a_one_pred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(chk_pred_hit));
  logic [AXI_WRITES-1:0] taken_ws_match;

  for (genvar s = 0; s < AXI_WRITES; s++) begin : g_taken_ws_cam
    assign taken_ws_match[s] = ws_valid_r[s] && (ws_addr_r[s] == wr_maddr);
  end

  a_no_hazard_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fire |-> (taken_ws_match == '0));
  a_check_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_fire |-> (wr_id == $past(chk_id)) && (wr_maddr == $past(chk_maddr)));
`endif

endmodule
