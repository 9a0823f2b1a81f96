// Formal harness of pvh_axim, by default at 4 trackers, 4 reads and 4
// writes in flight. The clients and the AXI slave are free inputs held to
// their rules, with every address in a space of four 64-byte lines so that
// accesses collide. One write and one read, each chosen when it is
// accepted, are followed to their end, and every access that is younger
// than them is checked against them for same-address ordering. A write is
// accepted at its push into the write-data FIFO.
module fv_axim
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS   = 4,
    parameter int unsigned AXI_READS  = 4,
    parameter int unsigned AXI_WRITES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input act_t i_act,

    input logic     i_lw_valid,
    input line_wr_t i_lw,

    input logic                          i_br_valid,
    input axi_addr_t                     i_br_addr,
    input logic       [             5:0] i_br_idx,
    input logic                          i_bw_valid,
    input axi_addr_t                     i_bw_addr,
    input logic       [             5:0] i_bw_idx,
    input logic       [BEATS*STRB_W-1:0] i_bw_strb,
    input dir_block_t                    i_bw_data,

    input logic                  i_awready,
    input logic                  i_wready,
    input logic                  i_bvalid,
    input logic [  AXI_ID_W-1:0] i_bid,
    input logic [           1:0] i_bresp,
    input logic                  i_arready,
    input logic                  i_rvalid,
    input logic [  AXI_ID_W-1:0] i_rid,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic [           1:0] i_rresp,
    input logic                  i_ruser,

    // Choice of the followed write and read
    input logic i_pick_wr,
    input logic i_pick_rd,
    input logic i_pick_br
);

  // IDs in use: line {00, trk} and block {01, idx}, trk and idx below 4
  localparam int unsigned IDS = 8;
  localparam int unsigned MADDR_W = AXI_ADDR_W - 6;
  localparam int unsigned CNT_W = 4;
  localparam int unsigned AWQ = 4;

  typedef logic [2:0] idx_t;
  typedef logic [MADDR_W-1:0] maddr_t;
  typedef logic [CNT_W-1:0] cnt_t;

  function automatic logic id_ok(logic [AXI_ID_W-1:0] id);
    return (id[7] == 1'b0) && (id[5:2] == '0);
  endfunction

  function automatic idx_t id_idx(logic [AXI_ID_W-1:0] id);
    return {id[6], id[1:0]};
  endfunction

  // ---------------------------------------------------------------------
  // Reset in the first cycle, and at any time later
  // ---------------------------------------------------------------------
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------
  logic                     lw_ready;
  logic                     lr_valid;
  rd_beat_t                 lr;
  logic                     br_ready;
  logic                     brd_valid;
  logic                     bw_ready;
  logic                     bw_done_valid;
  logic      [         5:0] bw_done_idx;
  logic                     awvalid;
  logic      [AXI_ID_W-1:0] awid;
  axi_addr_t                awaddr;
  logic      [         7:0] awlen;
  logic                     wvalid;
  logic                     wlast;
  logic                     bready;
  logic                     arvalid;
  logic      [AXI_ID_W-1:0] arid;
  axi_addr_t                araddr;
  logic      [         7:0] arlen;
  logic                     rready;
  logic                     rlast;

  pvh_axim #(
      .TRACKERS  (TRACKERS),
      .AXI_READS (AXI_READS),
      .AXI_WRITES(AXI_WRITES)
  ) u_axim (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_act          (i_act),
      .i_lw_valid     (i_lw_valid),
      .o_lw_ready     (lw_ready),
      .i_lw           (i_lw),
      .o_lr_valid     (lr_valid),
      .o_lr           (lr),
      .i_br_valid     (i_br_valid),
      .o_br_ready     (br_ready),
      .i_br_addr      (i_br_addr),
      .i_br_idx       (i_br_idx),
      .o_brd_valid    (brd_valid),
      .o_brd          (),
      .i_bw_valid     (i_bw_valid),
      .o_bw_ready     (bw_ready),
      .i_bw_addr      (i_bw_addr),
      .i_bw_idx       (i_bw_idx),
      .i_bw_strb      (i_bw_strb),
      .i_bw_data      (i_bw_data),
      .o_bw_done_valid(bw_done_valid),
      .o_bw_done_idx  (bw_done_idx),
      .o_awvalid      (awvalid),
      .i_awready      (i_awready),
      .o_awid         (awid),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_awsize       (),
      .o_awburst      (),
      .o_wvalid       (wvalid),
      .i_wready       (i_wready),
      .o_wdata        (),
      .o_wstrb        (),
      .o_wlast        (wlast),
      .o_wuser        (),
      .i_bvalid       (i_bvalid),
      .o_bready       (bready),
      .i_bid          (i_bid),
      .i_bresp        (i_bresp),
      .o_arvalid      (arvalid),
      .i_arready      (i_arready),
      .o_arid         (arid),
      .o_araddr       (araddr),
      .o_arlen        (arlen),
      .o_arsize       (),
      .o_arburst      (),
      .i_rvalid       (i_rvalid),
      .o_rready       (rready),
      .i_rid          (i_rid),
      .i_rdata        (i_rdata),
      .i_rresp        (i_rresp),
      .i_rlast        (rlast),
      .i_ruser        (i_ruser),
      .o_err          (),
      .o_err_cnt      ()
  );

  // ---------------------------------------------------------------------
  // Events at the ports
  // ---------------------------------------------------------------------
  logic   act_rd;
  idx_t   act_idx;
  maddr_t act_maddr;
  logic   br_fire;
  idx_t   br_ix;
  maddr_t br_maddr;
  logic   lw_fire;
  logic   bw_fire;
  logic   wr_fire;
  idx_t   wr_ix;
  maddr_t wr_maddr;
  logic   ar_hs;
  idx_t   ar_ix;
  logic   aw_hs;
  idx_t   aw_ix;
  logic   w_hs;
  logic   w_last_hs;
  logic   b_hs;
  idx_t   b_ix;
  logic   r_hs;
  idx_t   r_ix;

  assign act_rd    = i_act.valid && i_act.mem_rd;
  assign act_idx   = {1'b0, i_act.trk[1:0]};
  assign act_maddr = maddr_t'(i_act.addr[LINE_W-1:HASH_W]);
  assign br_fire   = i_br_valid && br_ready;
  assign br_ix     = {1'b1, i_br_idx[1:0]};
  assign br_maddr  = i_br_addr[AXI_ADDR_W-1:6];
  assign lw_fire   = i_lw_valid && lw_ready;
  assign bw_fire   = i_bw_valid && bw_ready;
  assign wr_fire   = lw_fire || bw_fire;
  assign wr_ix     = bw_fire ? {1'b1, i_bw_idx[1:0]} : {1'b0, i_lw.trk[1:0]};
  assign wr_maddr  = bw_fire ? i_bw_addr[AXI_ADDR_W-1:6] : i_lw.addr[AXI_ADDR_W-1:6];
  assign ar_hs     = arvalid && i_arready;
  assign ar_ix     = id_idx(arid);
  assign aw_hs     = awvalid && i_awready;
  assign aw_ix     = id_idx(awid);
  assign w_hs      = wvalid && i_wready;
  assign w_last_hs = w_hs && wlast;
  assign b_hs      = i_bvalid && bready;
  assign b_ix      = id_idx(i_bid);
  assign r_hs      = i_rvalid && rready;
  assign r_ix      = id_idx(i_rid);

  // ---------------------------------------------------------------------
  // Slave model: reads by ID, writes complete once AW and W are both done
  // ---------------------------------------------------------------------
  logic [IDS-1:0] rd_acc_r;  // accepted, not yet on AR
  logic [IDS-1:0] rd_out_r;  // AR done, last beat not yet returned
  logic [IDS-1:0] rd_beat_r;
  logic [TRACKERS-1:0] trk_busy_r;
  logic last_d1_r;
  logic last_d2_r;
  idx_t last_ix_d1_r;
  idx_t last_ix_d2_r;
  cnt_t wr_out_r[IDS];  // accepted, no B yet
  cnt_t wr_done_r[IDS];  // AW and W done, no B yet
  cnt_t pend_aw_r;  // accepted, AW not done
  cnt_t pend_w_r;  // accepted, last W beat not done
  cnt_t wr_total_r;
  idx_t awq_r[AWQ];  // AW done, W not done, in order
  logic [2:0] awq_cnt_r;
  logic [2:0] w_ahead_r;  // W bursts done ahead of their AW
  logic w_beat_r;

  logic r_last;
  logic aw_complete;
  logic w_complete;
  idx_t w_complete_ix;

  assign r_last = rd_beat_r[r_ix];
  assign rlast  = r_last;

  // AW handshake completes its write when its W went ahead; a last W beat
  // completes the oldest write whose AW is done
  assign aw_complete   = aw_hs && (w_ahead_r != '0);
  assign w_complete    = w_last_hs && ((awq_cnt_r != '0) || (aw_hs && (w_ahead_r == '0)));
  assign w_complete_ix = (awq_cnt_r != '0) ? awq_r[0] : aw_ix;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_acc_r     <= '0;
      rd_out_r     <= '0;
      rd_beat_r    <= '0;
      trk_busy_r   <= '0;
      last_d1_r    <= 1'b0;
      last_d2_r    <= 1'b0;
      last_ix_d1_r <= '0;
      last_ix_d2_r <= '0;
      for (int unsigned i = 0; i < IDS; i++) begin
        wr_out_r[i]  <= '0;
        wr_done_r[i] <= '0;
      end
      pend_aw_r  <= '0;
      pend_w_r   <= '0;
      wr_total_r <= '0;
      for (int unsigned i = 0; i < AWQ; i++) begin
        awq_r[i] <= '0;
      end
      awq_cnt_r <= '0;
      w_ahead_r <= '0;
      w_beat_r  <= 1'b0;
    end else begin
      logic [IDS-1:0] acc;
      logic [IDS-1:0] out;
      logic [IDS-1:0] beat;
      logic [TRACKERS-1:0] busy;
      idx_t q[AWQ];
      logic [2:0] qn;
      logic [2:0] ahead;

      // Reads
      acc  = rd_acc_r;
      out  = rd_out_r;
      beat = rd_beat_r;
      busy = trk_busy_r;
      if (act_rd) begin
        acc[act_idx] = 1'b1;
        busy[i_act.trk[1:0]] = 1'b1;
      end
      if (br_fire) begin
        acc[br_ix] = 1'b1;
      end
      if (ar_hs) begin
        acc[ar_ix]  = 1'b0;
        out[ar_ix]  = 1'b1;
        beat[ar_ix] = 1'b0;
      end
      if (r_hs) begin
        beat[r_ix] = !rd_beat_r[r_ix];
        if (r_last) begin
          out[r_ix] = 1'b0;
        end
      end
      // A tracker may read again once its last beat has been delivered
      if (last_d2_r && !last_ix_d2_r[2]) begin
        busy[last_ix_d2_r[1:0]] = 1'b0;
      end
      rd_acc_r     <= acc;
      rd_out_r     <= out;
      rd_beat_r    <= beat;
      trk_busy_r   <= busy;
      last_d1_r    <= r_hs && r_last;
      last_ix_d1_r <= r_ix;
      last_d2_r    <= last_d1_r;
      last_ix_d2_r <= last_ix_d1_r;

      // Writes
      for (int unsigned i = 0; i < IDS; i++) begin
        wr_out_r[i] <= wr_out_r[i] + cnt_t'(wr_fire && (wr_ix == idx_t'(i)))
            - cnt_t'(b_hs && (b_ix == idx_t'(i)));
        wr_done_r[i] <= wr_done_r[i] + cnt_t'(aw_complete && (aw_ix == idx_t'(i)))
            + cnt_t'(w_complete && (w_complete_ix == idx_t'(i)))
            - cnt_t'(b_hs && (b_ix == idx_t'(i)));
      end
      pend_aw_r  <= pend_aw_r + cnt_t'(wr_fire) - cnt_t'(aw_hs);
      pend_w_r   <= pend_w_r + cnt_t'(wr_fire) - cnt_t'(w_last_hs);
      wr_total_r <= wr_total_r + cnt_t'(wr_fire) - cnt_t'(b_hs);
      if (w_hs) begin
        w_beat_r <= !w_beat_r;
      end

      // AW IDs waiting for their W
      q = awq_r;
      qn = awq_cnt_r;
      ahead = w_ahead_r;
      if (aw_hs && (ahead != '0)) begin
        ahead = ahead - 1'b1;
      end else if (aw_hs) begin
        q[qn[1:0]] = aw_ix;
        qn = qn + 1'b1;
      end
      if (w_last_hs && (qn != '0)) begin
        for (int unsigned i = 0; i < AWQ - 1; i++) begin
          q[i] = q[i+1];
        end
        qn = qn - 1'b1;
      end else if (w_last_hs) begin
        ahead = ahead + 1'b1;
      end
      awq_r     <= q;
      awq_cnt_r <= qn;
      w_ahead_r <= ahead;
    end
  end

  // ---------------------------------------------------------------------
  // Client and slave rules
  // ---------------------------------------------------------------------
  // A write on offer stays on offer, with its line and ID, until taken
  logic       lw_held_r;
  logic [1:0] lw_line_r;
  logic [1:0] lw_trk_r;
  logic       bw_held_r;
  logic [1:0] bw_line_r;
  logic [1:0] bw_idx_r;

  always_ff @(posedge i_clk) begin
    lw_held_r <= i_rst_n && i_lw_valid && !lw_ready;
    lw_line_r <= i_lw.addr[7:6];
    lw_trk_r  <= i_lw.trk[1:0];
    bw_held_r <= i_rst_n && i_bw_valid && !bw_ready;
    bw_line_r <= i_bw_addr[7:6];
    bw_idx_r  <= i_bw_idx[1:0];
  end

  always_comb begin
    if (i_rst_n && lw_held_r) begin
      assume (i_lw_valid && (i_lw.addr[7:6] == lw_line_r) && (i_lw.trk[1:0] == lw_trk_r));
    end
    if (i_rst_n && bw_held_r) begin
      assume (i_bw_valid && (i_bw_addr[7:6] == bw_line_r) && (i_bw_idx[1:0] == bw_idx_r));
    end
  end

  always_comb begin
    if (i_rst_n) begin
      // Four lines
      assume (i_act.addr[LINE_W-1:HASH_W+2] == '0);
      assume (i_lw.addr[AXI_ADDR_W-1:8] == '0);
      assume (i_br_addr[AXI_ADDR_W-1:8] == '0);
      assume (i_bw_addr[AXI_ADDR_W-1:8] == '0);
      // IDs
      assume (!act_rd || (i_act.trk < trk_t'(TRACKERS)));
      assume (!act_rd || !trk_busy_r[i_act.trk[1:0]]);
      assume (!i_lw_valid || (i_lw.trk < trk_t'(TRACKERS)));
      assume (i_br_idx[5:2] == '0);
      assume (i_bw_idx[5:2] == '0);
      // Responses only for requests in flight
      assume (!i_rvalid || (id_ok(i_rid) && rd_out_r[r_ix]));
      assume (!i_bvalid || (id_ok(i_bid) && (wr_done_r[b_ix] != '0)));
    end
  end

  // ---------------------------------------------------------------------
  // Followed write: from acceptance to its B
  // ---------------------------------------------------------------------
  logic   fw_live_r;
  idx_t   fw_ix_r;
  maddr_t fw_addr_r;
  cnt_t   fw_aw_left_r;  // AWs to go up to and including its own
  cnt_t   fw_b_ahead_r;  // older writes of its ID still without B
  logic   fw_start;
  logic   fw_b;

  assign fw_start = wr_fire && i_pick_wr && !fw_live_r;
  assign fw_b     = fw_live_r && b_hs && (b_ix == fw_ix_r) && (fw_b_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fw_live_r    <= 1'b0;
      fw_ix_r      <= '0;
      fw_addr_r    <= '0;
      fw_aw_left_r <= '0;
      fw_b_ahead_r <= '0;
    end else if (fw_start) begin
      fw_live_r    <= 1'b1;
      fw_ix_r      <= wr_ix;
      fw_addr_r    <= wr_maddr;
      fw_aw_left_r <= pend_aw_r + 1'b1 - cnt_t'(aw_hs);
      fw_b_ahead_r <= wr_out_r[wr_ix] - cnt_t'(b_hs && (b_ix == wr_ix));
    end else if (fw_live_r) begin
      if (fw_b) begin
        fw_live_r <= 1'b0;
      end
      if (aw_hs && (fw_aw_left_r != '0)) begin
        fw_aw_left_r <= fw_aw_left_r - 1'b1;
      end
      if (b_hs && (b_ix == fw_ix_r) && (fw_b_ahead_r != '0)) begin
        fw_b_ahead_r <= fw_b_ahead_r - 1'b1;
      end
    end
  end

  // Reads accepted after the followed write, to its address
  logic [IDS-1:0] raw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_r <= '0;
    end else begin
      logic [IDS-1:0] raw;
      logic live;
      maddr_t addr;
      live = fw_live_r || fw_start;
      addr = fw_start ? wr_maddr : fw_addr_r;
      raw  = raw_r;
      if (r_hs && r_last) begin
        raw[r_ix] = 1'b0;
      end
      if (act_rd) begin
        raw[act_idx] = live && (act_maddr == addr);
      end
      if (br_fire) begin
        raw[br_ix] = live && (br_maddr == addr);
      end
      if (fw_b) begin
        raw = '0;
      end
      raw_r <= raw;
    end
  end

  // ---------------------------------------------------------------------
  // Followed read: from acceptance to its last beat
  // ---------------------------------------------------------------------
  logic   fr_live_r;
  idx_t   fr_ix_r;
  maddr_t fr_addr_r;
  cnt_t   fr_aw_older_r;  // older writes not yet on AW
  logic   fr_start_act;
  logic   fr_start_br;
  logic   fr_start;

  assign fr_start_act = act_rd && i_pick_rd && !fr_live_r && !(br_fire && i_pick_br);
  assign fr_start_br  = br_fire && i_pick_br && !fr_live_r;
  assign fr_start     = fr_start_act || fr_start_br;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fr_live_r     <= 1'b0;
      fr_ix_r       <= '0;
      fr_addr_r     <= '0;
      fr_aw_older_r <= '0;
    end else if (fr_start) begin
      fr_live_r     <= 1'b1;
      fr_ix_r       <= fr_start_br ? br_ix : act_idx;
      fr_addr_r     <= fr_start_br ? br_maddr : act_maddr;
      // A write accepted in the same cycle counts as older
      fr_aw_older_r <= pend_aw_r + cnt_t'(wr_fire) - cnt_t'(aw_hs);
    end else if (fr_live_r) begin
      if (r_hs && r_last && (r_ix == fr_ix_r)) begin
        fr_live_r <= 1'b0;
      end
      if (aw_hs && (fr_aw_older_r != '0)) begin
        fr_aw_older_r <= fr_aw_older_r - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Read data routed a cycle after its beat
  // ---------------------------------------------------------------------
  logic r_seen_r;
  idx_t r_seen_ix_r;
  logic r_seen_beat_r;
  logic b_seen_r;
  idx_t b_seen_ix_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_seen_r <= 1'b0;
      b_seen_r <= 1'b0;
    end else begin
      r_seen_r <= r_hs;
      b_seen_r <= b_hs;
    end
  end

  always_ff @(posedge i_clk) begin
    r_seen_ix_r   <= r_ix;
    r_seen_beat_r <= r_last;
    b_seen_ix_r   <= b_ix;
  end

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
  logic [3:0] reads_in_flight;

  always_comb begin
    reads_in_flight = 4'(arvalid);
    for (int unsigned i = 0; i < IDS; i++) begin
      reads_in_flight = reads_in_flight + 4'(rd_out_r[i]);
    end
  end

  // Same-address ordering
  a_raw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(arvalid && fw_live_r && raw_r[ar_ix]));
  a_waw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(awvalid && fw_live_r && (fw_aw_left_r == '0) && (awaddr[AXI_ADDR_W-1:6] == fw_addr_r)));
  a_war :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(awvalid && fr_live_r && (fr_aw_older_r == '0) &&
        (awaddr[AXI_ADDR_W-1:6] == fr_addr_r)));

  // AW in acceptance order, W bursts of two beats behind accepted writes
  a_aw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(awvalid && fw_live_r && (fw_aw_left_r == 4'd1)) ||
      ((id_idx(
      awid
  ) == fw_ix_r) && (awaddr[AXI_ADDR_W-1:6] == fw_addr_r)));
  a_aw_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !awvalid || (pend_aw_r != '0));
  a_aw_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !awvalid || id_ok(awid));
  a_w_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wvalid || (pend_w_r != '0));
  a_w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wvalid || (wlast == w_beat_r));
  a_aw_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !awvalid || ((awlen == 8'd1) && (awaddr[5:0] == '0)));

  // Reads: each accepted read goes out on AR once, with an ID not in flight
  a_ar_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !arvalid || (id_ok(
      arid
  ) && rd_acc_r[ar_ix]));
  a_ar_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !arvalid || !rd_out_r[ar_ix]);
  a_ar_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !arvalid || ((arlen == 8'd1) && (araddr[5:0] == '0)));

  // In flight
  a_reads_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_in_flight <= 4'(AXI_READS));
  a_writes_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_total_r <= cnt_t'(AXI_WRITES));

  // Every beat and B delivered once, to its client
  a_r_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lr_valid || brd_valid) == r_seen_r);
  a_r_client :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !r_seen_r || ((brd_valid == r_seen_ix_r[2]) && (lr.idx[1:0] == r_seen_ix_r[1:0]) &&
                    (lr.beat == r_seen_beat_r)));
  a_b_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bw_done_valid == (b_seen_r && b_seen_ix_r[2]));
  a_b_client :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !bw_done_valid || (bw_done_idx[1:0] == b_seen_ix_r[1:0]));

  // Ready outputs are high from the first cycle out of reset
  a_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rready && bready);

  // Scenarios the bound reaches
  c_raw_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fw_b && (raw_r != '0));
  // Writes pushed behind an older access to their address, which they then
  // wait for in the write-data FIFO
  c_war_push :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fr_live_r && !fr_start && wr_fire && (wr_maddr == fr_addr_r));
  c_waw_push :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fw_live_r && (fw_aw_left_r != '0) && wr_fire && (wr_maddr == fw_addr_r));
  c_push_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lw_valid && !lw_ready && (pend_w_r >= 4'd4));
  c_reads_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reads_in_flight == 4'(AXI_READS));
  c_writes_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr_total_r == cnt_t'(AXI_WRITES));

  // Model limits
  a_model_awq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (awq_cnt_r <= 3'(AWQ)) && (w_ahead_r <= 3'(AWQ)));

endmodule
