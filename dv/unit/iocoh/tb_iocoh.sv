// I/O port bench: an AXI master with legal and rejected transfers, a
// request-intake model handing out trackers, and a tracker and slot model
// that completes operations out of order. Writes carry random stash hints.
`timescale 1ns / 1ps

module tb_iocoh
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS = 64
);

  localparam int IDS = 4;
  localparam int LINES = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  cfg_t cfg;
  logic awvalid;
  logic awready;
  logic [IO_ID_W-1:0] awid;
  axi_addr_t awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [IO_AWUSER_W-1:0] awuser;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [IO_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [IO_ID_W-1:0] arid;
  axi_addr_t araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [IO_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic req_valid;
  logic req_ready;
  int_req_t req;
  trk_t req_trk;
  logic wr_valid;
  trk_t wr_trk;
  logic wr_beat;
  beat_t wr_data;
  strb_t wr_strb;
  logic wr_last;
  logic rd_valid;
  logic rd_ready;
  trk_t rd_trk;
  logic rd_beat;
  logic rd_data_valid;
  beat_t rd_data;
  logic rd_poison;
  logic done_valid;
  trk_t done_trk;
  logic done_err;
  logic [TRACKERS-1:0] evt_io;
  err_evt_t err;
  err_cnt_t err_cnt;

  pvh_iocoh #(
      .TRACKERS(TRACKERS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_awvalid      (awvalid),
      .o_awready      (awready),
      .i_awid         (awid),
      .i_awaddr       (awaddr),
      .i_awlen        (awlen),
      .i_awsize       (awsize),
      .i_awburst      (awburst),
      .i_awuser       (awuser),
      .i_wvalid       (wvalid),
      .o_wready       (wready),
      .i_wdata        (wdata),
      .i_wstrb        (wstrb),
      .i_wlast        (wlast),
      .o_bvalid       (bvalid),
      .i_bready       (bready),
      .o_bid          (bid),
      .o_bresp        (bresp),
      .i_arvalid      (arvalid),
      .o_arready      (arready),
      .i_arid         (arid),
      .i_araddr       (araddr),
      .i_arlen        (arlen),
      .i_arsize       (arsize),
      .i_arburst      (arburst),
      .o_rvalid       (rvalid),
      .i_rready       (rready),
      .o_rid          (rid),
      .o_rdata        (rdata),
      .o_rresp        (rresp),
      .o_rlast        (rlast),
      .o_req_valid    (req_valid),
      .i_req_ready    (req_ready),
      .o_req          (req),
      .i_req_trk      (req_trk),
      .o_wr_valid     (wr_valid),
      .o_wr_trk       (wr_trk),
      .o_wr_beat      (wr_beat),
      .o_wr_data      (wr_data),
      .o_wr_strb      (wr_strb),
      .o_wr_last      (wr_last),
      .o_rd_valid     (rd_valid),
      .i_rd_ready     (rd_ready),
      .o_rd_trk       (rd_trk),
      .o_rd_beat      (rd_beat),
      .i_rd_data_valid(rd_data_valid),
      .i_rd_data      (rd_data),
      .i_rd_poison    (rd_poison),
      .i_done_valid   (done_valid),
      .i_done_trk     (done_trk),
      .i_done_err     (done_err),
      .o_evt_io       (evt_io),
      .o_err          (err),
      .o_err_cnt      (err_cnt)
  );

  int errors = 0;
  longint cycle = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  // One AXI transfer as the master sees it
  typedef struct {
    bit              wr;
    int              id;
    longint unsigned addr;
    int              len;
    int              size;
    int              burst;
    stash_hint_t     hint;
    bit              bad;
    logic [255:0]    wdata[2];
    logic [31:0]     wstrb[2];
    logic [255:0]    slot_data[2];
    bit [1:0]        slot_pois;
    bit              full;
    int              trk;
    bit              issued;
    bit              written;
    int              wr_beats;
    bit              done;
    bit              err;
    bit              released;
    int              w_sent;
    int              r_beats;
    int              rd_reads;
  } xfer_t;

  xfer_t xf[int];
  int seq_next = 0;
  int aw_pend[$];
  int ar_pend[$];
  int w_pend[$];
  int req_expect[$];
  int b_order[IDS][$];
  int r_order[IDS][$];
  int trk_seq[int];
  int done_due[int];
  bit [TRACKERS-1:0] trk_used = '0;
  int exp_proto_errs = 0;
  int seen_proto_errs = 0;
  int cnt_due = 0;
  int cnt_next = 0;
  int cnt_total = 0;
  int rd_ret_trk = -1;
  int rd_ret_beat = 0;

  // Stats
  int n_wr = 0;
  int n_rd = 0;
  int n_bad = 0;
  int n_full = 0;
  int n_part = 0;
  int n_done_err = 0;
  int n_poison = 0;
  int n_same_id_waits = 0;
  int n_b = 0;
  int n_r = 0;
  int n_both_bad = 0;
  int n_hint = 0;
  int n_hint_part = 0;
  int n_rd_beside_hint = 0;
  int n_bad_hint = 0;

  // Phase controls
  int gen_pct = 30;
  int bad_pct = 8;
  int req_ready_pct = 70;
  int b_ready_pct = 80;
  int r_ready_pct = 80;
  int done_lat_max = 60;
  int max_open = 40;
  bit stim_on = 1'b1;

  // History for the stability checks
  logic bvalid_q = 1'b0;
  logic b_hs_q = 1'b0;
  logic [IO_ID_W-1:0] bid_q;
  logic [1:0] bresp_q;
  logic rvalid_q = 1'b0;
  logic r_hs_q = 1'b0;
  logic [IO_ID_W-1:0] rid_q;
  logic [AXI_DATA_W-1:0] rdata_q;
  logic [1:0] rresp_q;
  logic rlast_q;
  logic req_valid_q = 1'b0;
  logic req_hs_q = 1'b0;
  int_req_t req_q;

  function automatic logic [255:0] rand256();
    logic [255:0] v;
    for (int i = 0; i < 8; i++) begin
      v[i*32+:32] = $urandom;
    end
    return v;
  endfunction

  function automatic int open_count();
    return xf.size();
  endfunction

  // A new transfer, mostly legal, now and then one that must be rejected
  function automatic void gen_xfer(bit wr);
    xfer_t x;
    int s = seq_next++;
    x.wr = wr;
    x.id = $urandom_range(0, IDS - 1);
    x.addr = 64'h2_0000 + 64'($urandom_range(0, LINES - 1)) * 64 +
        (($urandom_range(0, 7) == 0) ? 64'($urandom_range(0, 32'hFFFF)) * 64 : 0);
    x.size = 5;
    x.burst = 1;
    x.len = $urandom_range(0, 1);
    if (x.len == 0) begin
      x.addr += 64
          '($urandom_range(0, 1) * 32 + (($urandom_range(0, 3) == 0) ? $urandom_range(0, 31) : 0));
    end else if ($urandom_range(0, 3) == 0) begin
      x.addr += 64'($urandom_range(0, 31));
    end
    if ($urandom_range(0, 99) < bad_pct) begin
      case ($urandom_range(
          0, 3
      ))
        0: x.len = $urandom_range(2, 9);
        1: x.size = $urandom_range(0, 4);
        2: x.burst = ($urandom_range(0, 1) == 0) ? 0 : 2;
        default: begin
          x.len  = 1;
          x.addr = (x.addr & ~64'h3F) + 32;
        end
      endcase
    end
    // A hint on a write, usually with STASH set; reads get none
    x.hint = '0;
    if (wr) begin
      x.hint.stash  = ($urandom_range(0, 2) != 0);
      x.hint.target = STASH_TGT_W'($urandom);
    end
    x.bad = !(x.size == 5 && x.burst == 1 && (x.len == 0 || (x.len == 1 && x.addr[5] == 0)));
    for (int b = 0; b < 2; b++) begin
      x.wdata[b] = rand256();
      x.wstrb[b] = ($urandom_range(0, 1) == 0) ? '1 : $urandom;
      x.slot_data[b] = rand256();
      x.slot_pois[b] = ($urandom_range(0, 99) < 4);
    end
    x.full = wr && !x.bad && x.len == 1 && x.addr[5:0] == 0 && x.wstrb[0] == '1 && x.wstrb[1] == '1;
    x.trk = -1;
    x.issued = 0;
    x.written = 0;
    x.wr_beats = 0;
    x.done = 0;
    x.err = 0;
    x.released = 0;
    x.w_sent = 0;
    x.r_beats = 0;
    x.rd_reads = 0;
    xf[s] = x;
    if (wr) begin
      aw_pend.push_back(s);
      w_pend.push_back(s);
    end else begin
      ar_pend.push_back(s);
    end
  endfunction

  // Strobes and beat index a slot write must carry
  function automatic logic [31:0] exp_strb(xfer_t x, int k);
    logic [31:0] m = x.wstrb[k];
    if (k == 0) m &= ('1 << x.addr[4:0]);
    return m;
  endfunction

  function automatic int exp_beat(xfer_t x, int k);
    return (x.len == 0) ? int'(x.addr[5]) : k;
  endfunction

  // ---------------------------------------------------------------------
  // Drive
  // ---------------------------------------------------------------------
  task automatic drive();
    if (stim_on && open_count() < max_open && $urandom_range(0, 99) < gen_pct) begin
      gen_xfer($urandom_range(0, 1));
    end

    // AWUSER is noise while AWVALID is low
    awvalid = 1'b0;
    awuser  = IO_AWUSER_W'($urandom);
    if (aw_pend.size() > 0) begin
      xfer_t x = xf[aw_pend[0]];
      awvalid = 1'b1;
      awid = IO_ID_W'(x.id);
      awaddr = axi_addr_t'(x.addr);
      awlen = 8'(x.len);
      awsize = 3'(x.size);
      awburst = 2'(x.burst);
      awuser = x.hint;
    end

    arvalid = 1'b0;
    if (ar_pend.size() > 0) begin
      xfer_t x = xf[ar_pend[0]];
      arvalid = 1'b1;
      arid = IO_ID_W'(x.id);
      araddr = axi_addr_t'(x.addr);
      arlen = 8'(x.len);
      arsize = 3'(x.size);
      arburst = 2'(x.burst);
    end

    // W beats may lead their AW
    wvalid = 1'b0;
    if (w_pend.size() > 0) begin
      xfer_t x = xf[w_pend[0]];
      int k = x.w_sent;
      wvalid = 1'b1;
      wdata  = (k < 2) ? x.wdata[k] : rand256();
      wstrb  = (k < 2) ? x.wstrb[k] : '1;
      wlast  = (k == x.len);
    end

    bready = ($urandom_range(0, 99) < b_ready_pct);
    rready = ($urandom_range(0, 99) < r_ready_pct);
    req_ready = ($urandom_range(0, 99) < req_ready_pct);
    rd_ready = ($urandom_range(0, 3) != 0);

    // Tracker for the next request: any free one
    begin
      int t;
      int tries = 0;
      do begin
        t = $urandom_range(0, TRACKERS - 1);
        tries++;
      end while (trk_used[t] && tries < 200);
      if (trk_used[t]) req_ready = 1'b0;
      req_trk = trk_t'(t);
    end

    // Slot read data, one cycle after the accepted request
    rd_data_valid = 1'b0;
    rd_data = rand256();
    rd_poison = 1'b0;
    if (rd_ret_trk >= 0) begin
      xfer_t x = xf[trk_seq[rd_ret_trk]];
      rd_data_valid = 1'b1;
      rd_data = x.slot_data[rd_ret_beat];
      rd_poison = x.slot_pois[rd_ret_beat];
      rd_ret_trk = -1;
    end

    // One completion a cycle, out of order
    done_valid = 1'b0;
    done_err   = 1'b0;
    foreach (done_due[t]) begin
      if (done_due[t] <= cycle) begin
        done_valid = 1'b1;
        done_trk   = trk_t'(t);
        done_err   = ($urandom_range(0, 99) < 5);
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Observe
  // ---------------------------------------------------------------------
  task automatic observe();
    bit aw_hs = awvalid && awready;
    bit ar_hs = arvalid && arready;
    bit w_hs = wvalid && wready;
    bit b_hs = bvalid && bready;
    bit r_hs = rvalid && rready;
    bit req_hs = req_valid && req_ready;
    bit rd_hs = rd_valid && rd_ready;

    if (!rst_n) return;

    // Error counts: every rejected transfer, one cycle after its handshake
    for (int t = 0; t < ERR_TYPES; t++) begin
      int want = (t == int'(ERR_PROTOCOL)) ? cnt_due : 0;
      if (int'(err_cnt[t]) != want)
        fail($sformatf("error count of type %0d is %0d, expected %0d", t, err_cnt[t], want));
    end
    cnt_total += int'(err_cnt[ERR_PROTOCOL]);
    cnt_next = 0;

    if (!cfg.enable && (awready || arready || wready)) fail("ready before enable");

    if (bvalid_q && !b_hs_q && (!bvalid || bid != bid_q || bresp != bresp_q))
      fail("B changed before ready");
    if (rvalid_q && !r_hs_q && (!rvalid || rid != rid_q || rdata != rdata_q ||
        rresp != rresp_q || rlast != rlast_q))
      fail("R changed before ready");
    if (req_valid_q && !req_hs_q && (!req_valid || req != req_q))
      fail("request changed before ready");

    // Arrival order: an AW taken with an AR counts as older
    if (aw_hs) begin
      int s = aw_pend.pop_front();
      b_order[xf[s].id].push_back(s);
      n_bad += int'(xf[s].bad);
      if (xf[s].bad && xf[s].hint.stash) n_bad_hint++;
      if (ar_hs && xf[s].hint.stash) n_rd_beside_hint++;
      if (xf[s].bad) begin
        exp_proto_errs++;
        cnt_next++;
      end else begin
        req_expect.push_back(s);
      end
      n_wr++;
    end
    if (ar_hs) begin
      int s = ar_pend.pop_front();
      r_order[xf[s].id].push_back(s);
      n_bad += int'(xf[s].bad);
      if (xf[s].bad) begin
        exp_proto_errs++;
        cnt_next++;
      end else begin
        req_expect.push_back(s);
      end
      n_rd++;
    end

    if (w_hs) begin
      int s = w_pend[0];
      if (xf[s].w_sent > xf[s].len) fail("W beat past the transfer");
      xf[s].w_sent++;
      if (xf[s].w_sent == xf[s].len + 1) void'(w_pend.pop_front());
    end

    // Requests in arrival order, with the right operation and line
    if (req_hs) begin
      if (req_expect.size() == 0) begin
        fail("request with nothing expected");
      end else begin
        int s = req_expect.pop_front();
        xfer_t x = xf[s];
        trk_op_e op = !x.wr ? OP_IO_READ : x.full ? OP_IO_WR_FULL : OP_IO_WR_PART;
        if (req.op != op) fail($sformatf("request op %s, expected %s", req.op.name(), op.name()));
        if (req.addr != line_addr_t'(x.addr >> 6)) fail("request line");
        // The AW hint rides with a write, a read carries none
        if (req.hint != (x.wr ? x.hint : stash_hint_t'('0)))
          fail($sformatf("request hint %0h, expected %0h", req.hint, x.wr ? x.hint : '0));
        if (x.wr && x.hint.stash) begin
          n_hint++;
          if (!x.full) n_hint_part++;
        end
        if (x.wr) begin
          // The previous write of the AWID has completed
          foreach (b_order[x.id][i]) begin
            int o = b_order[x.id][i];
            if (o == s) break;
            if (!xf[o].bad && !xf[o].done) fail("write issued before its AWID predecessor");
            if (!xf[o].bad) n_same_id_waits++;
          end
          if (x.full) n_full++;
          else n_part++;
        end
        if (trk_used[req_trk]) fail("tracker in use");
        trk_used[req_trk] = 1'b1;
        trk_seq[int'(req_trk)] = s;
        xf[s].trk = int'(req_trk);
        xf[s].issued = 1'b1;
        if (!x.wr) done_due[int'(req_trk)] = int'(cycle) + $urandom_range(2, done_lat_max);
      end
    end

    // Slot writes: the transfer's beats, strobes and last flag
    if (wr_valid) begin
      if (!trk_seq.exists(int'(wr_trk))) begin
        fail("slot write to an idle tracker");
      end else begin
        int s = trk_seq[int'(wr_trk)];
        xfer_t x = xf[s];
        int k = x.wr_beats;
        if (!x.wr || k > x.len) fail("slot write not expected");
        else begin
          if (int'(wr_beat) != exp_beat(x, k)) fail("slot write beat");
          if (wr_data != x.wdata[k]) fail("slot write data");
          if (wr_strb != exp_strb(x, k)) fail("slot write strobes");
          if (wr_last != (k == x.len)) fail("slot write last");
          xf[s].wr_beats++;
          if (k == x.len) done_due[int'(wr_trk)] = int'(cycle) + $urandom_range(2, done_lat_max);
        end
      end
    end

    if (done_valid) begin
      int s = trk_seq[int'(done_trk)];
      xf[s].done = 1'b1;
      xf[s].err  = done_err;
      if (done_err) n_done_err++;
      done_due.delete(int'(done_trk));
    end

    // Slot reads only after done, only the beats asked for
    if (rd_hs) begin
      if (!trk_seq.exists(int'(rd_trk))) begin
        fail("slot read of an idle tracker");
      end else begin
        int s = trk_seq[int'(rd_trk)];
        xfer_t x = xf[s];
        if (x.wr || !x.done) fail("slot read before done");
        if (int'(rd_beat) != exp_beat(x, x.rd_reads)) fail("slot read beat");
        xf[s].rd_reads++;
        rd_ret_trk  = int'(rd_trk);
        rd_ret_beat = int'(rd_beat);
      end
    end

    // B in order per ID
    if (b_hs) begin
      int id = int'(bid);
      if (b_order[id].size() == 0) begin
        fail("B with nothing open on the ID");
      end else begin
        int s = b_order[id].pop_front();
        xfer_t x = xf[s];
        logic [1:0] want = (x.bad || x.err) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        if (!x.bad && !x.done) fail("B before done");
        if (x.w_sent != x.len + 1) fail("B before the last W beat");
        if (bresp != want) fail($sformatf("BRESP %0d, expected %0d", bresp, want));
        if (x.bad || x.released) xf.delete(s);
        else xf[s].r_beats = -1;
        n_b++;
      end
    end

    // R beats in order per ID
    if (r_hs) begin
      int id = int'(rid);
      if (r_order[id].size() == 0) begin
        fail("R with nothing open on the ID");
      end else begin
        int s = r_order[id][0];
        xfer_t x = xf[s];
        int k = x.r_beats;
        bit last = (k == x.len);
        if (!x.bad && !x.done) fail("R before done");
        if (rlast != last) fail("RLAST");
        if (x.bad || x.err) begin
          if (rresp != AXI_RESP_SLVERR) fail("RRESP of a failed read");
        end else begin
          int bt = exp_beat(x, k);
          logic [1:0] want = x.slot_pois[bt] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          if (x.slot_pois[bt]) n_poison++;
          if (rresp != want) fail("RRESP");
          if (rdata != x.slot_data[bt]) fail("R data");
        end
        xf[s].r_beats++;
        if (last) begin
          void'(r_order[id].pop_front());
          if (x.bad || x.released) xf.delete(s);
          else xf[s].r_beats = -1;
          n_r++;
        end
      end
    end

    // Tracker release: once per operation, after its slot is no longer read
    for (int t = 0; t < TRACKERS; t++) begin
      if (evt_io[t]) begin
        if (!trk_seq.exists(t)) begin
          fail($sformatf("release of idle tracker %0d", t));
        end else begin
          int s = trk_seq[t];
          if (!xf[s].done) fail("release before done");
          if (!xf[s].wr && xf[s].rd_reads != xf[s].len + 1) fail("release before the slot reads");
          trk_used[t] = 1'b0;
          trk_seq.delete(t);
          if (xf[s].r_beats < 0) xf.delete(s);
          else xf[s].released = 1'b1;
        end
      end
    end

    if (err.valid) begin
      seen_proto_errs++;
      if (err.kind != ERR_PROTOCOL) fail("error kind");
    end
    if (cnt_next == 2) n_both_bad++;
    cnt_due = cnt_next;

    bvalid_q = bvalid;
    b_hs_q = b_hs;
    bid_q = bid;
    bresp_q = bresp;
    rvalid_q = rvalid;
    r_hs_q = r_hs;
    rid_q = rid;
    rdata_q = rdata;
    rresp_q = rresp;
    rlast_q = rlast;
    req_valid_q = req_valid;
    req_hs_q = req_hs;
    req_q = req;
  endtask

  task automatic run(int cycles);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      drive();
      #1;
      observe();
      cycle++;
    end
  endtask

  task automatic reset_all(int cycles);
    rst_n = 1'b0;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      drive();
      // The tracker and slot models are reset with the port
      done_valid = 1'b0;
      rd_data_valid = 1'b0;
      #1;
      if (i > 0 && (awready || arready || wready || bvalid || rvalid || req_valid ||
                    wr_valid || rd_valid || evt_io != '0 || err.valid))
        fail("port active in reset");
      cycle++;
    end
    xf.delete();
    aw_pend.delete();
    ar_pend.delete();
    w_pend.delete();
    req_expect.delete();
    for (int i = 0; i < IDS; i++) begin
      b_order[i].delete();
      r_order[i].delete();
    end
    trk_seq.delete();
    done_due.delete();
    trk_used = '0;
    rd_ret_trk = -1;
    exp_proto_errs = seen_proto_errs;
    cnt_total = exp_proto_errs;
    cnt_due = 0;
    bvalid_q = 1'b0;
    rvalid_q = 1'b0;
    req_valid_q = 1'b0;
    rst_n = 1'b1;
  endtask

  task automatic drain();
    stim_on = 1'b0;
    b_ready_pct = 100;
    r_ready_pct = 100;
    req_ready_pct = 100;
    for (int i = 0; i < 20000 && xf.size() > 0; i++) begin
      run(1);
    end
    run(5);
    if (xf.size() != 0) fail($sformatf("%0d transfers never finished", xf.size()));
    if (trk_used != '0) fail("trackers never released");
    if (seen_proto_errs != exp_proto_errs)
      fail($sformatf("%0d protocol errors logged, %0d expected", seen_proto_errs, exp_proto_errs));
    if (cnt_total != exp_proto_errs)
      fail($sformatf("%0d protocol errors counted, %0d expected", cnt_total, exp_proto_errs));
    stim_on = 1'b1;
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cfg = '0;
    awvalid = 1'b0;
    arvalid = 1'b0;
    wvalid = 1'b0;

    reset_all(4);

    // Held off until enable, with requests waiting
    run(30);
    if (n_wr + n_rd != 0) fail("transfers taken before enable");
    cfg.enable = 1'b1;

    run(4000);
    req_ready_pct = 20;
    b_ready_pct   = 30;
    r_ready_pct   = 30;
    run(3000);
    req_ready_pct = 100;
    b_ready_pct = 100;
    r_ready_pct = 100;
    done_lat_max = 5;
    gen_pct = 70;
    run(3000);
    drain();

    // Mostly rejected transfers, so that both channels fail in one cycle
    bad_pct = 60;
    gen_pct = 80;
    run(2000);
    drain();
    bad_pct = 8;

    // Reset in mid-traffic, then a transfer in the first cycle after it
    gen_pct = 40;
    done_lat_max = 40;
    run(1500);
    reset_all(3);
    run(3000);
    drain();

    $display("writes %0d (%0d full, %0d partial), reads %0d, rejected %0d", n_wr, n_full, n_part,
             n_rd, n_bad);
    $display("B %0d, R %0d, failed ops %0d, poisoned beats %0d, same-ID waits %0d", n_b, n_r,
             n_done_err, n_poison, n_same_id_waits);
    $display("cycles with two rejected transfers %0d", n_both_bad);
    $display("stashing writes %0d (%0d partial), rejected %0d, reads taken beside one %0d",
             n_hint, n_hint_part, n_bad_hint, n_rd_beside_hint);
    if (n_full < 50 || n_part < 200 || n_rd < 500 || n_done_err < 20 || n_poison < 10 ||
        n_same_id_waits < 50 || seen_proto_errs < 50 || n_both_bad < 10 || n_hint < 200 ||
        n_hint_part < 100 || n_bad_hint < 20 || n_rd_beside_hint < 50)
      fail("coverage of the random run too thin");
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL errors=%0d", errors);
    $finish;
  end

endmodule
