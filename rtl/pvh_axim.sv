// Memory master. Every transfer is one 64-byte line or directory block in
// two 256-bit beats. The read side keeps reads from acceptance to their last
// beat and the write side keeps writes from acceptance to their B; the two
// check each other's addresses so that accesses to one line leave in order.
// Error events of both sides share one detail queue and are counted where
// they are found.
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

  localparam int unsigned WS_W = $clog2(AXI_WRITES);
  localparam int unsigned MADDR_W = AXI_ADDR_W - 6;
  localparam int unsigned ERRQ = 4;
  localparam int unsigned EQ_W = 2;

  typedef logic [MADDR_W-1:0] maddr_t;

  // RREADY and BREADY follow the reset input itself. pvh_top gives this
  // unit its reset a cycle after the pin, so at the ports they still rise a
  // cycle after reset ends. A beat in the unit's first cycle out of reset
  // meets registers at their reset values and is taken as usual.
  assign o_rready = i_rst_n;
  assign o_bready = i_rst_n;

  // ---------------------------------------------------------------------
  // Read and write sides
  // ---------------------------------------------------------------------
  maddr_t act_maddr;
  maddr_t br_maddr;
  logic act_ws_hit;
  logic [WS_W-1:0] act_ws_slot;
  logic br_ws_hit;
  logic [WS_W-1:0] br_ws_slot;
  logic wr_fire;
  maddr_t wr_maddr;
  logic [WS_W-1:0] ws_alloc;
  maddr_t chk_maddr;
  logic chk_rd_hit;
  logic b_valid;
  logic [WS_W-1:0] b_slot;
  err_evt_t r_evt;
  err_evt_t b_evt;

  pvh_axim_rd #(
      .TRACKERS  (TRACKERS),
      .AXI_READS (AXI_READS),
      .AXI_WRITES(AXI_WRITES)
  ) u_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_live       (i_rst_n),
      .i_act        (i_act),
      .i_br_valid   (i_br_valid),
      .o_br_ready   (o_br_ready),
      .i_br_addr    (i_br_addr),
      .i_br_idx     (i_br_idx),
      .o_lr_valid   (o_lr_valid),
      .o_lr         (o_lr),
      .o_brd_valid  (o_brd_valid),
      .o_brd        (o_brd),
      .o_act_maddr  (act_maddr),
      .o_br_maddr   (br_maddr),
      .i_act_ws_hit (act_ws_hit),
      .i_act_ws_slot(act_ws_slot),
      .i_br_ws_hit  (br_ws_hit),
      .i_br_ws_slot (br_ws_slot),
      .i_wr_fire    (wr_fire),
      .i_wr_maddr   (wr_maddr),
      .i_ws_alloc   (ws_alloc),
      .i_chk_maddr  (chk_maddr),
      .o_chk_rd_hit (chk_rd_hit),
      .i_b_valid    (b_valid),
      .i_b_slot     (b_slot),
      .o_arvalid    (o_arvalid),
      .i_arready    (i_arready),
      .o_arid       (o_arid),
      .o_araddr     (o_araddr),
      .o_arlen      (o_arlen),
      .o_arsize     (o_arsize),
      .o_arburst    (o_arburst),
      .i_rvalid     (i_rvalid),
      .i_rid        (i_rid),
      .i_rdata      (i_rdata),
      .i_rresp      (i_rresp),
      .i_rlast      (i_rlast),
      .i_ruser      (i_ruser),
      .o_err        (r_evt)
  );

  pvh_axim_wr #(
      .AXI_WRITES(AXI_WRITES)
  ) u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_live         (i_rst_n),
      .i_lw_valid     (i_lw_valid),
      .o_lw_ready     (o_lw_ready),
      .i_lw           (i_lw),
      .i_bw_valid     (i_bw_valid),
      .o_bw_ready     (o_bw_ready),
      .i_bw_addr      (i_bw_addr),
      .i_bw_idx       (i_bw_idx),
      .i_bw_strb      (i_bw_strb),
      .i_bw_data      (i_bw_data),
      .o_bw_done_valid(o_bw_done_valid),
      .o_bw_done_idx  (o_bw_done_idx),
      .i_act_maddr    (act_maddr),
      .i_br_maddr     (br_maddr),
      .o_act_ws_hit   (act_ws_hit),
      .o_act_ws_slot  (act_ws_slot),
      .o_br_ws_hit    (br_ws_hit),
      .o_br_ws_slot   (br_ws_slot),
      .o_wr_fire      (wr_fire),
      .o_wr_maddr     (wr_maddr),
      .o_ws_alloc     (ws_alloc),
      .o_chk_maddr    (chk_maddr),
      .i_chk_rd_hit   (chk_rd_hit),
      .o_b_valid      (b_valid),
      .o_b_slot       (b_slot),
      .o_awvalid      (o_awvalid),
      .i_awready      (i_awready),
      .o_awid         (o_awid),
      .o_awaddr       (o_awaddr),
      .o_awlen        (o_awlen),
      .o_awsize       (o_awsize),
      .o_awburst      (o_awburst),
      .o_wvalid       (o_wvalid),
      .i_wready       (i_wready),
      .o_wdata        (o_wdata),
      .o_wstrb        (o_wstrb),
      .o_wlast        (o_wlast),
      .o_wuser        (o_wuser),
      .i_bvalid       (i_bvalid),
      .i_bid          (i_bid),
      .i_bresp        (i_bresp),
      .o_err          (b_evt)
  );

  // ---------------------------------------------------------------------
  // Error events: poisoned reads and failed writes, one out a cycle
  // ---------------------------------------------------------------------
  err_evt_t errq_r[ERRQ];
  logic [EQ_W-1:0] errq_head_r;
  logic [EQ_W:0] errq_cnt_r;
  logic [EQ_W-1:0] errq_tail;

  assign errq_tail = errq_head_r + errq_cnt_r[EQ_W-1:0];

  // A burst that overruns the queue loses its newest details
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
      if (r_evt.valid && (count < (EQ_W + 1)'(ERRQ))) begin
        count = count + 1'b1;
      end
      if (b_evt.valid && (count < (EQ_W + 1)'(ERRQ))) begin
        count = count + 1'b1;
      end
      errq_cnt_r <= count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_evt.valid) begin
      errq_r[errq_tail] <= r_evt;
    end
    if (b_evt.valid) begin
      errq_r[errq_tail+EQ_W'(r_evt.valid)] <= b_evt;
    end
  end

  always_comb begin
    o_err = errq_r[errq_head_r];
    o_err.valid = (errq_cnt_r != '0);
  end

  // Counts are taken where the events are found, so a detail that the full
  // queue drops is still counted
  err_cnt_t err_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_cnt_r <= '0;
    end else begin
      err_cnt_r             <= '0;
      err_cnt_r[ERR_POISON] <= ERR_CNT_W'(r_evt.valid);
      err_cnt_r[ERR_MEMORY] <= ERR_CNT_W'(b_evt.valid);
    end
  end

  assign o_err_cnt = err_cnt_r;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_errq_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) errq_cnt_r <= (EQ_W + 1)'(ERRQ));
`endif

endmodule
