// I/O-coherent AXI4 slave. Every transfer is one line operation, kept in
// a small op table whose age matrix gives the AW/AR arrival order. Requests
// go to pvh_req_in in that order, a write only once its W beats are all in
// and the previous write of its AWID has completed. Its data is then copied
// from the W queue into the tracker's slot. B and R leave in order per ID
// from pvh_iocoh_resp, and read beats come from the slot after the tracker
// reports done. A write's AWUSER stash hint rides with its line operation.
module pvh_iocoh
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // AXI4 slave
    input  logic                        i_awvalid,
    output logic                        o_awready,
    input  logic      [    IO_ID_W-1:0] i_awid,
    input  axi_addr_t                   i_awaddr,
    input  logic      [            7:0] i_awlen,
    input  logic      [            2:0] i_awsize,
    input  logic      [            1:0] i_awburst,
    input  logic      [IO_AWUSER_W-1:0] i_awuser,
    input  logic                        i_wvalid,
    output logic                        o_wready,
    input  logic      [ AXI_DATA_W-1:0] i_wdata,
    input  logic      [ AXI_STRB_W-1:0] i_wstrb,
    input  logic                        i_wlast,
    output logic                        o_bvalid,
    input  logic                        i_bready,
    output logic      [    IO_ID_W-1:0] o_bid,
    output logic      [            1:0] o_bresp,
    input  logic                        i_arvalid,
    output logic                        o_arready,
    input  logic      [    IO_ID_W-1:0] i_arid,
    input  axi_addr_t                   i_araddr,
    input  logic      [            7:0] i_arlen,
    input  logic      [            2:0] i_arsize,
    input  logic      [            1:0] i_arburst,
    output logic                        o_rvalid,
    input  logic                        i_rready,
    output logic      [    IO_ID_W-1:0] o_rid,
    output logic      [ AXI_DATA_W-1:0] o_rdata,
    output logic      [            1:0] o_rresp,
    output logic                        o_rlast,

    // Line operations through pvh_req_in
    output logic     o_req_valid,
    input  logic     i_req_ready,
    output int_req_t o_req,
    input  trk_t     i_req_trk,

    // Write data into the slot
    output logic  o_wr_valid,
    output trk_t  o_wr_trk,
    output logic  o_wr_beat,
    output beat_t o_wr_data,
    output strb_t o_wr_strb,
    output logic  o_wr_last,

    // Slot read for read data
    output logic  o_rd_valid,
    input  logic  i_rd_ready,
    output trk_t  o_rd_trk,
    output logic  o_rd_beat,
    input  logic  i_rd_data_valid,
    input  beat_t i_rd_data,
    input  logic  i_rd_poison,

    // Completion from the tracker, release back to it
    input  logic                i_done_valid,
    input  trk_t                i_done_trk,
    input  logic                i_done_err,
    output logic [TRACKERS-1:0] o_evt_io,

    output err_evt_t o_err,

    output err_cnt_t o_err_cnt
);

  localparam int unsigned OPS = IO_TRK_CAP;
  localparam int unsigned OP_W = $clog2(OPS);
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned OFF_W = 6;
  localparam strb_t ALL_STRB = '1;

  typedef logic [OPS-1:0] op_vec_t;

  typedef struct packed {
    logic  beat;
    strb_t strb;
    beat_t data;
  } wq_t;

  // Oldest member of a set, by the age matrix
  function automatic op_vec_t oldest(op_vec_t set, op_vec_t older[OPS]);
    op_vec_t pick;
    for (int unsigned i = 0; i < OPS; i++) begin
      pick[i] = set[i] && ((older[i] & set) == '0);
    end
    return pick;
  endfunction

  function automatic logic [OP_W-1:0] encode(op_vec_t vec);
    logic [OP_W-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < OPS; i++) begin
      if (vec[i]) begin
        idx = idx | OP_W'(i);
      end
    end
    return idx;
  endfunction

  function automatic op_vec_t lowest(op_vec_t vec);
    return vec & ~(vec - 1'b1);
  endfunction

  // Transfers that fit one line: 32-byte beats, INCR, at most two beats
  function automatic logic bad_xfer(logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                    logic addr5);
    return (size != AXI_SIZE_32B) || (burst != AXI_BURST_INCR) || (len > 8'd1) ||
        ((len == 8'd1) && addr5);
  endfunction

  logic live_r;

  // Op table
  op_vec_t op_valid_r;
  op_vec_t op_wr_r;
  op_vec_t op_bad_r;
  op_vec_t op_issued_r;
  op_vec_t op_done_r;
  op_vec_t op_err_r;
  op_vec_t op_wdone_r;
  op_vec_t op_full_r;
  logic [IO_ID_W-1:0] op_id_r[OPS];
  line_addr_t op_line_r[OPS];
  logic [OFF_W-1:0] op_off_r[OPS];
  logic [7:0] op_len_r[OPS];
  stash_hint_t op_hint_r[OPS];
  trk_t op_trk_r[OPS];
  op_vec_t older_r[OPS];

  op_vec_t same_awid[OPS];
  op_vec_t same_dir_id[OPS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  for (genvar i = 0; i < OPS; i++) begin : g_pair
    for (genvar j = 0; j < OPS; j++) begin : g_col
      assign same_awid[i][j]   = op_wr_r[j] && (op_id_r[j] == op_id_r[i]);
      assign same_dir_id[i][j] = (op_wr_r[j] == op_wr_r[i]) && (op_id_r[j] == op_id_r[i]);
    end
  end

  // ---------------------------------------------------------------------
  // AW and AR intake, one slot each in a cycle. An AW and an AR taken
  // together count the AW as older.
  // ---------------------------------------------------------------------
  logic aw_ready_r;
  logic ar_ready_r;
  logic aw_fire;
  logic ar_fire;
  logic aw_bad;
  logic ar_bad;
  op_vec_t free_vec;
  op_vec_t slot_a;
  op_vec_t slot_b;
  op_vec_t aw_vec;
  op_vec_t ar_vec;
  op_vec_t alloc_vec;
  op_vec_t release_vec;
  op_vec_t free_next;
  logic err_pend_next;

  assign o_awready = aw_ready_r;
  assign o_arready = ar_ready_r;
  assign aw_fire = i_awvalid && aw_ready_r;
  assign ar_fire = i_arvalid && ar_ready_r;
  assign aw_bad = bad_xfer(i_awlen, i_awsize, i_awburst, i_awaddr[5]);
  assign ar_bad = bad_xfer(i_arlen, i_arsize, i_arburst, i_araddr[5]);

  assign free_vec = ~op_valid_r;
  assign slot_a = lowest(free_vec);
  assign slot_b = lowest(free_vec & ~slot_a);
  assign aw_vec = aw_fire ? slot_a : '0;
  assign ar_vec = !ar_fire ? '0 : aw_fire ? slot_b : slot_a;
  assign alloc_vec = aw_vec | ar_vec;
  assign free_next = (free_vec & ~alloc_vec) | release_vec;

  // Ready again only with two free slots, so both channels can be taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_ready_r <= 1'b0;
      ar_ready_r <= 1'b0;
    end else begin
      aw_ready_r <= i_cfg.enable && ((free_next & (free_next - 1'b1)) != '0) && !err_pend_next;
      ar_ready_r <= i_cfg.enable && ((free_next & (free_next - 1'b1)) != '0) && !err_pend_next;
    end
  end

  // ---------------------------------------------------------------------
  // W intake: beats belong to the oldest write whose data is not all in.
  // The target is kept in a register so that WREADY does not wait for the
  // age matrix.
  // ---------------------------------------------------------------------
  op_vec_t w_tgt;
  op_vec_t w_tgt_r;
  op_vec_t w_open;
  op_vec_t w_rest;
  op_vec_t w_tgt_next;
  logic w_any;
  logic [OP_W-1:0] w_slot;
  logic w_bad;
  logic [7:0] w_cnt_r;
  logic w_last;
  logic w_fire;
  strb_t w_strb;
  logic w_beat;
  logic wq_full;
  logic wq_empty;
  logic wq_push;
  logic wq_pop;
  logic [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  wq_t wq_in;
  wq_t wq_out;

  assign w_open = op_valid_r & op_wr_r & ~op_wdone_r;
  assign w_tgt = w_tgt_r;
  assign w_any = (w_tgt != '0);
  assign w_slot = encode(w_tgt);
  assign w_bad = ((w_tgt & op_bad_r) != '0);
  assign w_last = (w_cnt_r == op_len_r[w_slot]);
  assign o_wready = live_r && i_cfg.enable && w_any && (w_bad || !wq_full);
  assign w_fire = i_wvalid && o_wready;

  // Every open write is older than one taken in this cycle, which is the
  // target only when none is left
  assign w_rest = w_open & ~((w_fire && w_last) ? w_tgt : '0);
  assign w_tgt_next = (w_rest != '0) ? oldest(w_rest, older_r) : aw_vec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_tgt_r <= '0;
    end else begin
      w_tgt_r <= w_tgt_next;
    end
  end

  // Bytes below the start address of the first beat are not written
  assign w_strb  = (w_cnt_r == '0) ? (i_wstrb & (ALL_STRB << op_off_r[w_slot][4:0])) : i_wstrb;
  assign w_beat  = op_off_r[w_slot][5] || w_cnt_r[0];

  assign wq_push = w_fire && !w_bad;
  assign wq_in   = '{beat: w_beat, strb: w_strb, data: i_wdata};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_cnt_r <= '0;
    end else if (w_fire) begin
      w_cnt_r <= w_last ? '0 : w_cnt_r + 1'b1;
    end
  end

  pvh_fifo #(
      .WIDTH($bits(wq_t)),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wq_push),
      .i_data (wq_in),
      .o_full (wq_full),
      .i_pop  (wq_pop),
      .o_data (wq_out),
      .o_empty(wq_empty),
      .o_count(wq_count)
  );

  // ---------------------------------------------------------------------
  // Requests in arrival order
  // ---------------------------------------------------------------------
  op_vec_t rq_old;
  op_vec_t wr_blocked;
  logic [OP_W-1:0] rq_slot;
  logic rq_is_wr;
  logic rq_fire;
  logic mv_busy_r;
  logic mv_left_r;
  trk_t mv_trk_r;

  assign rq_old   = oldest(op_valid_r & ~op_bad_r & ~op_issued_r, older_r);
  assign rq_slot  = encode(rq_old);
  assign rq_is_wr = op_wr_r[rq_slot];

  // An older write of the same AWID that has not completed
  for (genvar i = 0; i < OPS; i++) begin : g_wr_blocked
    assign wr_blocked[i] =
        ((older_r[i] & op_valid_r & ~op_bad_r & ~op_done_r & same_awid[i]) != '0);
  end

  assign o_req_valid = (rq_old != '0) &&
      (!rq_is_wr || (op_wdone_r[rq_slot] && !wr_blocked[rq_slot] && !mv_busy_r));
  assign o_req.op = !rq_is_wr ? OP_IO_READ : op_full_r[rq_slot] ? OP_IO_WR_FULL : OP_IO_WR_PART;
  assign o_req.addr = op_line_r[rq_slot];
  assign o_req.tag = txn_t'({rq_slot, op_id_r[rq_slot]});
  assign o_req.hint = op_hint_r[rq_slot];
  assign rq_fire = o_req_valid && i_req_ready;

  // Slot fill: the queue head holds the data of the write just issued
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mv_busy_r <= 1'b0;
      mv_left_r <= 1'b0;
    end else if (rq_fire && rq_is_wr) begin
      mv_busy_r <= 1'b1;
      mv_left_r <= op_len_r[rq_slot][0];
    end else if (mv_busy_r) begin
      mv_busy_r <= mv_left_r;
      mv_left_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rq_fire && rq_is_wr) begin
      mv_trk_r <= i_req_trk;
    end
  end

  assign wq_pop = mv_busy_r;
  assign o_wr_valid = mv_busy_r;
  assign o_wr_trk = mv_trk_r;
  assign o_wr_beat = wq_out.beat;
  assign o_wr_data = wq_out.data;
  assign o_wr_strb = wq_out.strb;
  assign o_wr_last = !mv_left_r;

  // ---------------------------------------------------------------------
  // Completion and responses
  // ---------------------------------------------------------------------
  op_vec_t done_hit;

  for (genvar i = 0; i < OPS; i++) begin : g_done
    assign done_hit[i] = i_done_valid && op_valid_r[i] && op_issued_r[i] && !op_done_r[i] &&
        (op_trk_r[i] == i_done_trk);
  end

  pvh_iocoh_resp #(
      .TRACKERS(TRACKERS),
      .OPS     (OPS)
  ) u_resp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_op_valid     (op_valid_r),
      .i_op_wr        (op_wr_r),
      .i_op_bad       (op_bad_r),
      .i_op_done      (op_done_r),
      .i_op_err       (op_err_r),
      .i_op_wdone     (op_wdone_r),
      .i_older        (older_r),
      .i_op_id        (op_id_r),
      .i_op_off       (op_off_r),
      .i_op_len       (op_len_r),
      .i_op_trk       (op_trk_r),
      .i_same_dir_id  (same_dir_id),
      .o_release      (release_vec),
      .o_bvalid       (o_bvalid),
      .i_bready       (i_bready),
      .o_bid          (o_bid),
      .o_bresp        (o_bresp),
      .o_rvalid       (o_rvalid),
      .i_rready       (i_rready),
      .o_rid          (o_rid),
      .o_rdata        (o_rdata),
      .o_rresp        (o_rresp),
      .o_rlast        (o_rlast),
      .o_rd_valid     (o_rd_valid),
      .i_rd_ready     (i_rd_ready),
      .o_rd_trk       (o_rd_trk),
      .o_rd_beat      (o_rd_beat),
      .i_rd_data_valid(i_rd_data_valid),
      .i_rd_data      (i_rd_data),
      .i_rd_poison    (i_rd_poison),
      .o_evt_io       (o_evt_io)
  );

  // ---------------------------------------------------------------------
  // Op table update
  // ---------------------------------------------------------------------
  for (genvar i = 0; i < OPS; i++) begin : g_op
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        op_valid_r[i]  <= 1'b0;
        op_wr_r[i]     <= 1'b0;
        op_bad_r[i]    <= 1'b0;
        op_issued_r[i] <= 1'b0;
        op_done_r[i]   <= 1'b0;
        op_err_r[i]    <= 1'b0;
        op_wdone_r[i]  <= 1'b0;
        op_full_r[i]   <= 1'b0;
        older_r[i]     <= '0;
      end else if (alloc_vec[i]) begin
        op_valid_r[i]  <= 1'b1;
        op_wr_r[i]     <= aw_vec[i];
        op_bad_r[i]    <= aw_vec[i] ? aw_bad : ar_bad;
        op_issued_r[i] <= 1'b0;
        op_done_r[i]   <= 1'b0;
        op_err_r[i]    <= 1'b0;
        op_wdone_r[i]  <= !aw_vec[i];
        op_full_r[i]   <= aw_vec[i] && !aw_bad && (i_awlen == 8'd1);
        older_r[i]     <= op_valid_r | (ar_vec[i] ? aw_vec : '0);
      end else begin
        older_r[i] <= older_r[i] & ~alloc_vec;
        if (release_vec[i]) begin
          op_valid_r[i] <= 1'b0;
        end
        if (rq_fire && rq_old[i]) begin
          op_issued_r[i] <= 1'b1;
        end
        if (done_hit[i]) begin
          op_done_r[i] <= 1'b1;
          op_err_r[i]  <= i_done_err;
        end
        if (w_fire && w_tgt[i]) begin
          op_full_r[i] <= op_full_r[i] && (w_strb == '1);
          if (w_last) begin
            op_wdone_r[i] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (alloc_vec[i]) begin
        op_id_r[i]   <= aw_vec[i] ? i_awid : i_arid;
        op_line_r[i] <= aw_vec[i] ? i_awaddr[PA_W-1:6] : i_araddr[PA_W-1:6];
        op_off_r[i]  <= aw_vec[i] ? i_awaddr[5:0] : i_araddr[5:0];
        op_len_r[i]  <= aw_vec[i] ? i_awlen : i_arlen;
        op_hint_r[i] <= aw_vec[i] ? stash_hint_t'(i_awuser) : '0;
      end
      if (rq_fire && rq_old[i]) begin
        op_trk_r[i] <= i_req_trk;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Rejected transfers are logged as protocol errors
  // ---------------------------------------------------------------------
  err_evt_t aw_evt;
  err_evt_t ar_evt;
  err_evt_t err_out_r;
  err_evt_t err_pend_r;

  always_comb begin
    aw_evt       = '0;
    aw_evt.valid = aw_fire && aw_bad;
    aw_evt.kind  = ERR_PROTOCOL;
    aw_evt.addr  = i_awaddr[PA_W-1:6];
    aw_evt.info  = {1'b1, i_awburst, i_awsize, 2'd0, i_awlen};
    ar_evt       = '0;
    ar_evt.valid = ar_fire && ar_bad;
    ar_evt.kind  = ERR_PROTOCOL;
    ar_evt.addr  = i_araddr[PA_W-1:6];
    ar_evt.info  = {1'b0, i_arburst, i_arsize, 2'd0, i_arlen};
  end

  // Intake stops while an event waits, so at most one is ever held
  assign err_pend_next = aw_evt.valid && ar_evt.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_out_r  <= '0;
      err_pend_r <= '0;
    end else if (err_pend_r.valid) begin
      err_out_r  <= err_pend_r;
      err_pend_r <= '0;
    end else begin
      err_out_r  <= aw_evt.valid ? aw_evt : ar_evt;
      err_pend_r <= err_pend_next ? ar_evt : '0;
    end
  end

  assign o_err = err_out_r;

  // Register fields other units use, and a count kept for the assertions
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg, wq_count};

  // Both channels can reject a transfer in one cycle; each is counted here
  // and not from the logged detail
  err_cnt_t err_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_cnt_r <= '0;
    end else begin
      err_cnt_r               <= '0;
      err_cnt_r[ERR_PROTOCOL] <= ERR_CNT_W'(aw_evt.valid) + ERR_CNT_W'(ar_evt.valid);
    end
  end

  assign o_err_cnt = err_cnt_r;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_intake_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (aw_fire || ar_fire) |-> (slot_a != '0) && (!(aw_fire && ar_fire) || (slot_b != '0)));
  a_no_err_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err_pend_r.valid |-> !aw_fire && !ar_fire);
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> (i_wlast == w_last));
  a_mover_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mv_busy_r |-> !wq_empty);
  a_wq_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wq_count) <= WQ_DEPTH);
  a_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> $onehot(done_hit));
  a_w_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_tgt_r == oldest(w_open, older_r));
  a_read_no_hint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !rq_is_wr |-> o_req.hint == '0);
`endif

endmodule
