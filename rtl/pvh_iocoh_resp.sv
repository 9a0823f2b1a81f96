// Responses of the I/O slave. An operation may answer once it is done (or
// was rejected) and no older operation of its ID and direction is still in
// the table; these ready sets are registered, so a response is picked a
// cycle after it becomes ready. B leaves from a register; a read transfer
// is handed to one read engine that fetches its beats from the tracker's
// slot into a small R queue, or answers a rejected read with zero data.
module pvh_iocoh_resp
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned OPS      = IO_TRK_CAP
) (
    input logic i_clk,
    input logic i_rst_n,

    // Op table
    input logic [OPS-1:0] i_op_valid,
    input logic [OPS-1:0] i_op_wr,
    input logic [OPS-1:0] i_op_bad,
    input logic [OPS-1:0] i_op_done,
    input logic [OPS-1:0] i_op_err,
    input logic [OPS-1:0] i_op_wdone,
    input logic [OPS-1:0] i_older[OPS],
    input logic [IO_ID_W-1:0] i_op_id[OPS],
    input logic [5:0] i_op_off[OPS],
    input logic [7:0] i_op_len[OPS],
    input trk_t i_op_trk[OPS],
    input logic [OPS-1:0] i_same_dir_id[OPS],
    output logic [OPS-1:0] o_release,

    // AXI4 B and R
    output logic                       o_bvalid,
    input  logic                       i_bready,
    output logic      [   IO_ID_W-1:0] o_bid,
    output logic      [           1:0] o_bresp,
    output logic                       o_rvalid,
    input  logic                       i_rready,
    output logic      [   IO_ID_W-1:0] o_rid,
    output logic      [AXI_DATA_W-1:0] o_rdata,
    output logic      [           1:0] o_rresp,
    output logic                       o_rlast,

    // Slot read for read data
    output logic  o_rd_valid,
    input  logic  i_rd_ready,
    output trk_t  o_rd_trk,
    output logic  o_rd_beat,
    input  logic  i_rd_data_valid,
    input  beat_t i_rd_data,
    input  logic  i_rd_poison,

    // Release back to the tracker
    output logic [TRACKERS-1:0] o_evt_io
);

  localparam int unsigned OP_W = $clog2(OPS);
  localparam int unsigned RQ_DEPTH = 4;
  localparam int unsigned RQ_CNT_W = $clog2(RQ_DEPTH + 1);

  typedef logic [OPS-1:0] op_vec_t;

  typedef struct packed {
    logic [IO_ID_W-1:0] id;
    logic [1:0]         resp;
    logic               last;
    beat_t              data;
  } rq_t;

  // ---------------------------------------------------------------------
  // Ready sets, registered
  // ---------------------------------------------------------------------
  op_vec_t head_of_id;
  op_vec_t b_rdy_r;
  op_vec_t r_rdy_r;
  op_vec_t release_vec;

  for (genvar i = 0; i < OPS; i++) begin : g_head
    assign head_of_id[i] = ((i_older[i] & i_op_valid & i_same_dir_id[i]) == '0);
  end

  // Every condition holds until the release, so a registered set differs
  // from the current one only by the operations released in this cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_rdy_r <= '0;
      r_rdy_r <= '0;
    end else begin
      b_rdy_r <= i_op_valid & i_op_wr & i_op_wdone & (i_op_bad | i_op_done) & head_of_id &
          ~release_vec;
      r_rdy_r <= i_op_valid & ~i_op_wr & (i_op_bad | i_op_done) & head_of_id & ~release_vec;
    end
  end

  // ---------------------------------------------------------------------
  // B
  // ---------------------------------------------------------------------
  op_vec_t b_grant;
  logic [OP_W-1:0] b_slot;
  logic b_any;
  logic b_load;
  logic bvalid_r;
  logic [IO_ID_W-1:0] bid_r;
  logic [1:0] bresp_r;

  pvh_arb_rr #(
      .N(OPS)
  ) u_b_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (b_rdy_r),
      .i_advance(b_load),
      .o_grant  (b_grant),
      .o_index  (b_slot),
      .o_valid  (b_any)
  );

  assign b_load = b_any && (!bvalid_r || i_bready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
    end else if (b_load) begin
      bvalid_r <= 1'b1;
    end else if (i_bready) begin
      bvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_load) begin
      bid_r   <= i_op_id[b_slot];
      bresp_r <= (i_op_bad[b_slot] || i_op_err[b_slot]) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  assign o_bvalid = bvalid_r;
  assign o_bid = bid_r;
  assign o_bresp = bresp_r;

  // ---------------------------------------------------------------------
  // R: one transfer at a time reads its beats from the slot
  // ---------------------------------------------------------------------
  op_vec_t r_grant;
  logic [OP_W-1:0] r_slot;
  logic r_pick_bad;
  logic r_pick_err;
  logic r_pick_beat;
  logic [7:0] r_pick_len;
  logic [IO_ID_W-1:0] r_pick_id;
  trk_t r_pick_trk;
  logic r_any;
  logic r_load;
  logic eng_busy_r;
  logic eng_good_r;
  logic eng_err_r;
  logic eng_beat_r;
  logic [7:0] eng_len_r;
  logic [7:0] eng_sent_r;
  logic eng_last;
  logic [IO_ID_W-1:0] eng_id_r;
  trk_t eng_trk_r;
  logic pend_r;
  logic pend_err_r;
  logic pend_last_r;
  logic pend_good_r;
  logic [IO_ID_W-1:0] pend_id_r;
  trk_t pend_trk_r;
  logic [RQ_CNT_W-1:0] rq_count;
  logic rq_space;
  logic rd_fire;
  logic zero_push;
  logic rq_push;
  logic rq_empty;
  logic rq_full;
  rq_t rq_in;
  rq_t rq_out;

  pvh_arb_rr #(
      .N(OPS)
  ) u_r_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (r_rdy_r),
      .i_advance(r_load),
      .o_grant  (r_grant),
      .o_index  (r_slot),
      .o_valid  (r_any)
  );

  assign r_load = r_any && !eng_busy_r;

  // Picked transfer, an AND-OR select by the one-hot grant, which is faster
  // than a mux on the encoded slot
  always_comb begin
    r_pick_bad  = 1'b0;
    r_pick_err  = 1'b0;
    r_pick_beat = 1'b0;
    r_pick_len  = '0;
    r_pick_id   = '0;
    r_pick_trk  = '0;
    for (int unsigned op = 0; op < OPS; op++) begin
      if (r_grant[op]) begin
        r_pick_bad  = r_pick_bad | i_op_bad[op];
        r_pick_err  = r_pick_err | i_op_err[op];
        r_pick_beat = r_pick_beat | i_op_off[op][5];
        r_pick_len  = r_pick_len | i_op_len[op];
        r_pick_id   = r_pick_id | i_op_id[op];
        r_pick_trk  = r_pick_trk | i_op_trk[op];
      end
    end
  end
  assign rq_space = ({1'b0, rq_count} + (RQ_CNT_W + 1)'(pend_r)) < (RQ_CNT_W + 1)'(RQ_DEPTH);

  // One slot read outstanding; the next may go in the cycle its data returns
  assign o_rd_valid = eng_busy_r && eng_good_r && rq_space && (!pend_r || i_rd_data_valid);
  assign o_rd_trk = eng_trk_r;
  assign o_rd_beat = eng_beat_r;
  assign rd_fire = o_rd_valid && i_rd_ready;

  // Rejected reads answer with zero data and no slot read
  assign zero_push = eng_busy_r && !eng_good_r && rq_space && !pend_r;

  // The picked length is registered as it is and the beats are counted up
  // from zero, so no arithmetic follows the arbiter. A good two-beat read
  // starts at beat 0, which lets the offset alone give the first beat.
  assign eng_last = (eng_sent_r == eng_len_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_busy_r <= 1'b0;
    end else if (r_load) begin
      eng_busy_r <= 1'b1;
    end else if ((rd_fire || zero_push) && eng_last) begin
      eng_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_load) begin
      eng_good_r <= !r_pick_bad;
      eng_err_r  <= r_pick_bad || r_pick_err;
      eng_beat_r <= r_pick_beat;
      eng_len_r  <= r_pick_len;
      eng_sent_r <= '0;
      eng_id_r   <= r_pick_id;
      eng_trk_r  <= r_pick_trk;
    end else if (rd_fire || zero_push) begin
      eng_beat_r <= 1'b1;
      eng_sent_r <= eng_sent_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= 1'b0;
    end else if (rd_fire) begin
      pend_r <= 1'b1;
    end else if (i_rd_data_valid) begin
      pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_fire) begin
      pend_err_r  <= eng_err_r;
      pend_last_r <= eng_last;
      pend_good_r <= eng_good_r;
      pend_id_r   <= eng_id_r;
      pend_trk_r  <= eng_trk_r;
    end
  end

  always_comb begin
    rq_push = 1'b0;
    rq_in   = '0;
    if (pend_r && i_rd_data_valid) begin
      rq_push = 1'b1;
      rq_in.id = pend_id_r;
      rq_in.resp = (pend_err_r || i_rd_poison) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      rq_in.last = pend_last_r;
      rq_in.data = i_rd_data;
    end else if (zero_push) begin
      rq_push = 1'b1;
      rq_in.id = eng_id_r;
      rq_in.resp = AXI_RESP_SLVERR;
      rq_in.last = eng_last;
    end
  end

  pvh_fifo #(
      .WIDTH($bits(rq_t)),
      .DEPTH(RQ_DEPTH)
  ) u_rq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rq_push),
      .i_data (rq_in),
      .o_full (rq_full),
      .i_pop  (o_rvalid && i_rready),
      .o_data (rq_out),
      .o_empty(rq_empty),
      .o_count(rq_count)
  );

  assign o_rvalid = !rq_empty;
  assign o_rid = rq_out.id;
  assign o_rdata = rq_out.data;
  assign o_rresp = rq_out.resp;
  assign o_rlast = rq_out.last;

  // ---------------------------------------------------------------------
  // Release the tracker once its response no longer needs the slot
  // ---------------------------------------------------------------------
  logic [TRACKERS-1:0] evt_io_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_io_r <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        evt_io_r[t] <= (b_load && !i_op_bad[b_slot] && (i_op_trk[b_slot] == TRK_W'(t))) ||
            (pend_r && i_rd_data_valid && pend_last_r && pend_good_r && (pend_trk_r == TRK_W'(t)));
      end
    end
  end

  assign o_evt_io = evt_io_r;
  assign release_vec = (b_load ? b_grant : '0) | (r_load ? r_grant : '0);
  assign o_release = release_vec;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bid
  ) && $stable(
      o_bresp
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rid
  ) && $stable(
      o_rdata
  ) && $stable(
      o_rresp
  ) && $stable(
      o_rlast
  ));
  a_rq_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(rq_count) + 32'(pend_r)) <= RQ_DEPTH);
  a_rd_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_data_valid |-> pend_r);
  a_rq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_push |-> !rq_full);
  a_pick_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_any |-> (r_pick_len == i_op_len[r_slot]) && (r_pick_trk == i_op_trk[r_slot]) &&
      (r_pick_id == i_op_id[r_slot]) && (r_pick_bad == i_op_bad[r_slot]));
  a_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_load && !i_op_bad[r_slot] |-> (i_op_len[r_slot] == '0) || !i_op_off[r_slot][5]);
  a_engine_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eng_busy_r |-> eng_sent_r <= eng_len_r);
  a_ready_still_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((b_rdy_r | r_rdy_r) & ~(i_op_valid & (i_op_bad | i_op_done) & head_of_id)) == '0);
`endif

endmodule
