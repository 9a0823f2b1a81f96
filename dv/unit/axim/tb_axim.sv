// Memory master bench: client models, an AXI memory with random latency,
// interleaved read beats, back-pressure and error responses, a reference
// memory updated in acceptance order, an ordering monitor, and a check that
// a write with room in the write-data FIFO is never refused.
`timescale 1ns / 1ps

module tb_axim
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS   = 64,
    parameter int unsigned AXI_READS  = 64,
    parameter int unsigned AXI_WRITES = 64
);

  localparam longint unsigned BLOCK_BASE = 64'h0000_4000_0000;
  localparam int LINE_POOL = (TRACKERS > 16) ? 20 : 6;
  localparam int BLOCK_POOL = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  act_t act;
  logic lw_valid;
  logic lw_ready;
  line_wr_t lw;
  logic lr_valid;
  rd_beat_t lr;
  logic br_valid;
  logic br_ready;
  axi_addr_t br_addr;
  logic [5:0] br_idx;
  logic brd_valid;
  rd_beat_t brd;
  logic bw_valid;
  logic bw_ready;
  axi_addr_t bw_addr;
  logic [5:0] bw_idx;
  logic [BEATS*STRB_W-1:0] bw_strb;
  dir_block_t bw_data;
  logic bw_done_valid;
  logic [5:0] bw_done_idx;
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  axi_addr_t awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wuser;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  axi_addr_t araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic ruser;
  err_evt_t err;
  err_cnt_t err_cnt;

  pvh_axim #(
      .TRACKERS  (TRACKERS),
      .AXI_READS (AXI_READS),
      .AXI_WRITES(AXI_WRITES)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_act          (act),
      .i_lw_valid     (lw_valid),
      .o_lw_ready     (lw_ready),
      .i_lw           (lw),
      .o_lr_valid     (lr_valid),
      .o_lr           (lr),
      .i_br_valid     (br_valid),
      .o_br_ready     (br_ready),
      .i_br_addr      (br_addr),
      .i_br_idx       (br_idx),
      .o_brd_valid    (brd_valid),
      .o_brd          (brd),
      .i_bw_valid     (bw_valid),
      .o_bw_ready     (bw_ready),
      .i_bw_addr      (bw_addr),
      .i_bw_idx       (bw_idx),
      .i_bw_strb      (bw_strb),
      .i_bw_data      (bw_data),
      .o_bw_done_valid(bw_done_valid),
      .o_bw_done_idx  (bw_done_idx),
      .o_awvalid      (awvalid),
      .i_awready      (awready),
      .o_awid         (awid),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_awsize       (awsize),
      .o_awburst      (awburst),
      .o_wvalid       (wvalid),
      .i_wready       (wready),
      .o_wdata        (wdata),
      .o_wstrb        (wstrb),
      .o_wlast        (wlast),
      .o_wuser        (wuser),
      .i_bvalid       (bvalid),
      .o_bready       (bready),
      .i_bid          (bid),
      .i_bresp        (bresp),
      .o_arvalid      (arvalid),
      .i_arready      (arready),
      .o_arid         (arid),
      .o_araddr       (araddr),
      .o_arlen        (arlen),
      .o_arsize       (arsize),
      .o_arburst      (arburst),
      .i_rvalid       (rvalid),
      .o_rready       (rready),
      .i_rid          (rid),
      .i_rdata        (rdata),
      .i_rresp        (rresp),
      .i_rlast        (rlast),
      .i_ruser        (ruser),
      .o_err          (err),
      .o_err_cnt      (err_cnt)
  );

  // ---------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------
  int errors = 0;
  longint cycle = 0;
  int seq_next = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  // Client read, keyed by AXI ID while outstanding
  typedef struct {
    bit              is_blk;
    int              seq;
    longint unsigned maddr;        // 64-byte memory address
    line_addr_t      line;         // line address a line read was asked for
    logic [511:0]    expect_data;
    bit              loaded;       // seen on AR
    int              beats;        // beats delivered to the client
    bit [1:0]        pois;         // poison the memory gave per beat
    longint          last_r;       // cycle of the last R handshake
    bit              r_done;
  } rd_op_t;

  // Client write in acceptance order
  typedef struct {
    bit              is_blk;
    int              seq;
    int              id;
    longint unsigned maddr;
    logic [63:0]     strb;
    logic [1:0]      poison;
    logic [511:0]    data;
    bit              aw_loaded;
    int              w_beats;
    bit              b_done;
  } wr_op_t;

  rd_op_t rd_ops[int];
  rd_op_t rd_retired[$];
  wr_op_t wr_ops[$];
  logic [511:0] ref_mem[longint unsigned];
  logic [511:0] mem[longint unsigned];

  typedef struct {
    err_type_e  kind;
    line_addr_t addr;
  } exp_err_t;
  exp_err_t exp_errs[$];
  int err_seen = 0;
  int err_expected = 0;
  bit details_may_drop = 1'b0;
  int details_dropped = 0;

  // Counts expected on o_err_cnt: a poisoned read the cycle after its last
  // beat reaches the client, a write error two cycles after its B
  int pois_due = 0;
  int mem_due = 0;
  int mem_due2 = 0;
  int pois_next = 0;
  int n_both_cnt = 0;

  // Stats
  int n_act_rd = 0;
  int n_blk_rd = 0;
  int n_lw = 0;
  int n_bw = 0;
  int n_direct_checked = 0;
  int n_hazard_waits = 0;
  int n_push_behind = 0;
  int room_wait = 0;
  int n_interleaved = 0;
  int n_poison = 0;
  int n_berr = 0;

  function automatic logic [511:0] init_line(longint unsigned maddr);
    logic [511:0] v;
    for (int i = 0; i < 16; i++) begin
      v[i*32+:32] = 32'(maddr * 2654435761) ^ 32'(i * 40503) ^ 32'(maddr >> 20);
    end
    return v;
  endfunction

  function automatic logic [511:0] merge(logic [511:0] old, logic [511:0] data, logic [63:0] strb);
    for (int b = 0; b < 64; b++) begin
      if (strb[b]) begin
        old[b*8+:8] = data[b*8+:8];
      end
    end
    return old;
  endfunction

  function automatic logic [511:0] ref_get(longint unsigned a);
    return ref_mem.exists(a) ? ref_mem[a] : init_line(a);
  endfunction

  function automatic logic [511:0] mem_get(longint unsigned a);
    return mem.exists(a) ? mem[a] : init_line(a);
  endfunction

  function automatic int rd_id(bit is_blk, int idx);
    return (is_blk ? 64 : 0) + idx;
  endfunction

  // ---------------------------------------------------------------------
  // Memory model state
  // ---------------------------------------------------------------------
  typedef struct {
    int              id;
    longint unsigned maddr;
    logic [511:0]    data;
    longint          ready_at;
    int              beat;
  } sl_rd_t;

  typedef struct {
    int              id;
    longint unsigned maddr;
  } sl_aw_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strb;
  } sl_w_t;

  typedef struct {
    int              id;
    longint unsigned maddr;
    logic [511:0]    data;
    logic [63:0]     strb;
    longint          ready_at;
  } sl_b_t;

  sl_rd_t sl_rd[$];
  sl_aw_t sl_aw[$];
  sl_w_t sl_w[$];
  sl_w_t sl_w_cur;
  int sl_w_beat = 0;
  sl_b_t sl_b[$];
  int r_cur = -1;
  int b_cur = -1;
  int last_r_id = -1;

  // Phase controls
  int ar_ready_pct = 80;
  int aw_ready_pct = 80;
  int w_ready_pct = 80;
  int rd_lat_max = 40;
  int b_lat_max = 40;
  int act_pct = 30;
  int lw_pct = 25;
  int br_pct = 10;
  int bw_pct = 10;
  int poison_pct = 3;
  int berr_pct = 3;
  bit stim_on = 1'b1;
  bit wr_far = 1'b0;  // writes away from the read pools, so that many are in flight

  // Client driving state
  bit lw_hold = 1'b0;
  bit bw_hold = 1'b0;
  bit br_hold = 1'b0;
  bit act_now = 1'b0;
  bit act_mem_rd = 1'b0;
  bit [TRK_MAX-1:0] trk_busy = '0;
  bit [63:0] blk_rd_busy = '0;

  // Monitor history
  logic arvalid_q = 1'b0;
  logic ar_hs_q = 1'b0;
  logic [AXI_ID_W-1:0] arid_q;
  axi_addr_t araddr_q;
  logic awvalid_q = 1'b0;
  logic aw_hs_q = 1'b0;
  logic [AXI_ID_W-1:0] awid_q;
  axi_addr_t awaddr_q;
  logic wvalid_q = 1'b0;
  logic w_hs_q = 1'b0;
  logic [AXI_DATA_W-1:0] wdata_q;
  logic [AXI_STRB_W-1:0] wstrb_q;
  logic wlast_q;
  logic wuser_q;
  int tb_rd_inflight = 0;
  int tb_wr_inflight = 0;
  int w_op_ptr = 0;
  int direct_expect_id = -1;
  int bw_done_expect = -1;

  function automatic longint unsigned pick_line_maddr();
    if ($urandom_range(0, 9) < 8) begin
      return 64'h1000 + 64'($urandom_range(0, LINE_POOL - 1)) * 64;
    end
    return 64'($urandom_range(0, 32'hFFFF)) * 64;
  endfunction

  function automatic longint unsigned pick_block_maddr();
    return BLOCK_BASE + 64'($urandom_range(0, BLOCK_POOL - 1)) * 64;
  endfunction

  function automatic logic [511:0] rand512();
    logic [511:0] v;
    for (int i = 0; i < 16; i++) begin
      v[i*32+:32] = $urandom;
    end
    return v;
  endfunction

  function automatic logic [63:0] rand_strb();
    int k = $urandom_range(0, 3);
    if (k < 2) return '1;
    if (k == 2) return {$urandom, $urandom};
    return 64'hFFFF_FFFF_0000_0000;
  endfunction

  // Oldest outstanding write of an ID
  function automatic int oldest_wr_of_id(int id);
    for (int i = 0; i < wr_ops.size(); i++) begin
      if (wr_ops[i].id == id && wr_ops[i].aw_loaded && !wr_ops[i].b_done) return i;
    end
    return -1;
  endfunction

  function automatic bit wr_outstanding_to(longint unsigned maddr);
    foreach (wr_ops[i]) begin
      if (wr_ops[i].maddr == maddr && !wr_ops[i].b_done) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Accepted writes that may still hold a write-data FIFO entry (AW not
  // seen or W beats not all taken) and writes without B. The memory master
  // has at least this much room, and frees it a cycle or two after the
  // handshakes.
  function automatic bit wr_room_seen();
    int in_fifo = 0;
    int no_b = 0;
    foreach (wr_ops[i]) begin
      if (!wr_ops[i].aw_loaded || wr_ops[i].w_beats < 2) in_fifo++;
      if (!wr_ops[i].b_done) no_b++;
    end
    return (in_fifo < 4) && (no_b < AXI_WRITES);
  endfunction

  function automatic bit rd_outstanding_to(longint unsigned maddr);
    foreach (rd_ops[id]) begin
      if (rd_ops[id].maddr == maddr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit rd_waiting_ar();
    foreach (rd_ops[id]) begin
      if (!rd_ops[id].loaded) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------
  // Drive: every input for the coming cycle
  // ---------------------------------------------------------------------
  task automatic drive();
    logic [511:0] junk;
    // Memory ready signals
    arready = ($urandom_range(0, 99) < ar_ready_pct);
    awready = ($urandom_range(0, 99) < aw_ready_pct);
    wready  = ($urandom_range(0, 99) < w_ready_pct);

    // R: keep the beat on offer until taken, else pick a ready read whose
    // ID has nothing older, at random among IDs
    if (r_cur < 0) begin
      int cands[$];
      for (int i = 0; i < sl_rd.size(); i++) begin
        bit older_same = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (sl_rd[j].id == sl_rd[i].id) older_same = 1'b1;
        end
        if (!older_same && sl_rd[i].ready_at <= cycle) cands.push_back(i);
      end
      if (cands.size() > 0 && $urandom_range(0, 9) < 8) begin
        r_cur = cands[$urandom_range(0, cands.size()-1)];
        rid   = AXI_ID_W'(sl_rd[r_cur].id);
        rdata = sl_rd[r_cur].data[sl_rd[r_cur].beat*256+:256];
        rlast = (sl_rd[r_cur].beat == 1);
        ruser = ($urandom_range(0, 99) < poison_pct);
        rresp = ($urandom_range(0, 99) < poison_pct) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
    rvalid = (r_cur >= 0);

    // B
    if (b_cur < 0) begin
      int cands[$];
      for (int i = 0; i < sl_b.size(); i++) begin
        bit older_same = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (sl_b[j].id == sl_b[i].id) older_same = 1'b1;
        end
        if (!older_same && sl_b[i].ready_at <= cycle) cands.push_back(i);
      end
      if (cands.size() > 0 && $urandom_range(0, 9) < 7) begin
        b_cur = cands[$urandom_range(0, cands.size()-1)];
        bid   = AXI_ID_W'(sl_b[b_cur].id);
        bresp = ($urandom_range(0, 99) < berr_pct) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
    bvalid = (b_cur >= 0);

    // D3 decisions: junk in every field, a line read now and then
    junk = rand512();
    act = junk[$bits(act_t)-1:0];
    act.valid = 1'b0;
    act.mem_rd = 1'b0;
    act_now = 1'b0;
    if (stim_on && rst_n && $urandom_range(0, 99) < 50) begin
      act.valid = 1'b1;
      if ($urandom_range(0, 99) < act_pct * 2) begin
        int trk = $urandom_range(0, TRACKERS - 1);
        if (!trk_busy[trk]) begin
          longint unsigned maddr = pick_line_maddr();
          act.mem_rd = 1'b1;
          act.trk = trk_t'(trk);
          // Line index from the memory address, PA[8:6] at random
          act.addr = {39'(maddr >> 6), 3'($urandom_range(0, 7))};
          act_now = 1'b1;
        end
      end
    end

    // Line write from a slot
    if (!lw_hold && stim_on && rst_n && $urandom_range(0, 99) < lw_pct) begin
      lw_hold = 1'b1;
      lw.trk = trk_t'($urandom_range(0, TRACKERS - 1));
      lw.addr = axi_addr_t'(wr_far ? 64'h1000_0000 + 64'($urandom_range(0, 32'hFFFF)) * 64 :
                            pick_line_maddr());
      lw.strb = rand_strb();
      lw.poison = 2'($urandom_range(0, 3) == 0 ? $urandom_range(0, 3) : 0);
      lw.data = rand512();
    end
    lw_valid = lw_hold;

    // Directory block write
    if (!bw_hold && stim_on && rst_n && $urandom_range(0, 99) < bw_pct) begin
      bw_hold = 1'b1;
      bw_idx  = 6'($urandom_range(0, 7));
      bw_addr = axi_addr_t'(wr_far ? BLOCK_BASE + 64'($urandom_range(16, 32'hFFFF)) * 64 :
                            pick_block_maddr());
      bw_strb = rand_strb();
      bw_data = rand512();
    end
    bw_valid = bw_hold;

    // Directory block read
    if (!br_hold && stim_on && rst_n && $urandom_range(0, 99) < br_pct) begin
      int idx = $urandom_range(0, 63);
      if (!blk_rd_busy[idx]) begin
        br_hold = 1'b1;
        br_idx  = 6'(idx);
        br_addr = axi_addr_t'(pick_block_maddr());
      end
    end
    br_valid = br_hold;
  endtask

  // ---------------------------------------------------------------------
  // Observe: the handshakes of this cycle, checked and applied
  // ---------------------------------------------------------------------
  task automatic observe();
    bit lw_fire = lw_valid && lw_ready;
    bit bw_fire = bw_valid && bw_ready;
    bit br_fire = br_valid && br_ready;
    bit ar_hs = arvalid && arready;
    bit aw_hs = awvalid && awready;
    bit w_hs = wvalid && wready;
    bit r_hs = rvalid && rready;
    bit b_hs = bvalid && bready;
    bit ar_new = arvalid && (!arvalid_q || ar_hs_q);
    bit aw_new = awvalid && (!awvalid_q || aw_hs_q);

    if (!rst_n) begin
      return;
    end

    if (!rready || !bready) fail("RREADY or BREADY low out of reset");

    // Error counts, independent of the detail queue
    for (int t = 0; t < ERR_TYPES; t++) begin
      int want = (t == int'(ERR_POISON)) ? pois_due : (t == int'(ERR_MEMORY)) ? mem_due : 0;
      if (int'(err_cnt[t]) != want)
        fail($sformatf("error count of type %0d is %0d, expected %0d", t, err_cnt[t], want));
    end
    if (pois_due != 0 && mem_due != 0) n_both_cnt++;
    pois_next = 0;
    if (lw_fire && bw_fire) fail("two writes accepted in one cycle");

    // A write is pushed whenever the FIFO and the write slots have room,
    // whatever is outstanding to its address
    if ((lw_valid || bw_valid) && !lw_fire && !bw_fire && wr_room_seen()) begin
      room_wait++;
      if (room_wait > 4) fail("a write waits with room in the write-data FIFO");
    end else begin
      room_wait = 0;
    end

    // Handshake stability on the master channels
    if (arvalid_q && !ar_hs_q && (!arvalid || arid != arid_q || araddr != araddr_q))
      fail("AR changed before ready");
    if (awvalid_q && !aw_hs_q && (!awvalid || awid != awid_q || awaddr != awaddr_q))
      fail("AW changed before ready");
    if (wvalid_q && !w_hs_q && (!wvalid || wdata != wdata_q || wstrb != wstrb_q ||
        wlast != wlast_q || wuser != wuser_q))
      fail("W changed before ready");
    if (arvalid && (arlen != 8'd1 || arsize != 3'd5 || arburst != 2'b01 || araddr[5:0] != 0))
      fail("AR burst shape");
    if (awvalid && (awlen != 8'd1 || awsize != 3'd5 || awburst != 2'b01 || awaddr[5:0] != 0))
      fail("AW burst shape");

    // Direct load: expected one cycle after a qualifying read
    if (direct_expect_id >= 0) begin
      if (!(ar_new && int'(arid) == direct_expect_id))
        fail($sformatf("line read %0h not on AR the cycle after D3", direct_expect_id));
      n_direct_checked++;
      direct_expect_id = -1;
    end

    // Completed block writes report one cycle after B
    if (bw_done_expect >= 0) begin
      if (!bw_done_valid || int'(bw_done_idx) != bw_done_expect)
        fail($sformatf("block write %0d done not reported", bw_done_expect));
      bw_done_expect = -1;
    end else if (bw_done_valid) begin
      fail("unexpected block write done");
    end

    // AR loaded: the read's older same-address writes have their B
    if (ar_new) begin
      int id = int'(arid);
      if (!rd_ops.exists(id) || rd_ops[id].loaded) begin
        fail($sformatf("AR for unknown read %0h", id));
      end else begin
        if (longint'(araddr) != rd_ops[id].maddr) fail("AR address");
        foreach (wr_ops[i]) begin
          if (wr_ops[i].maddr == rd_ops[id].maddr && wr_ops[i].seq < rd_ops[id].seq &&
              !wr_ops[i].b_done)
            fail($sformatf("read %0h issued before an older write's B", id));
        end
        rd_ops[id].loaded = 1'b1;
        $display("TRACE %0d AR id %0h addr %h", cycle, id, araddr);
        tb_rd_inflight++;
        if (tb_rd_inflight > AXI_READS) fail("reads in flight above the limit");
      end
    end

    // Client writes enter the reference memory first: a write taken in the
    // same cycle as a read is the older one
    if (lw_fire || bw_fire) begin
      wr_op_t w;
      w.is_blk = bw_fire;
      w.seq = seq_next++;
      w.id = bw_fire ? (64 + int'(bw_idx)) : int'(lw.trk);
      w.maddr = bw_fire ? longint'(bw_addr) : longint'(lw.addr);
      w.strb = bw_fire ? bw_strb : lw.strb;
      w.poison = bw_fire ? 2'b00 : lw.poison;
      w.data = bw_fire ? bw_data : lw.data;
      w.aw_loaded = 1'b0;
      w.w_beats = 0;
      w.b_done = 1'b0;
      // Accepted behind older accesses to its address, which it then waits for
      if (rd_outstanding_to(w.maddr) || wr_outstanding_to(w.maddr)) n_push_behind++;
      $display("TRACE %0d push seq %0d id %0h addr %h slot %0d", cycle, w.seq, w.id, w.maddr, dut.u_wr.ws_alloc);
      ref_mem[w.maddr] = merge(ref_get(w.maddr), w.data, w.strb);
      wr_ops.push_back(w);
      if (bw_fire) begin
        n_bw++;
        bw_hold = 1'b0;
      end else begin
        n_lw++;
        lw_hold = 1'b0;
      end
    end

    // Line read from D3
    if (act.valid && act.mem_rd) begin
      rd_op_t r;
      longint unsigned maddr = longint'(line_byte_addr(act.addr));
      int id = rd_id(1'b0, int'(act.trk));
      r.is_blk = 1'b0;
      r.seq = seq_next++;
      r.maddr = maddr;
      r.line = act.addr;
      r.expect_data = ref_get(maddr);
      r.loaded = 1'b0;
      r.beats = 0;
      r.pois = '0;
      r.last_r = -1;
      r.r_done = 1'b0;
      // The AR register takes it directly when it is free and nothing blocks.
      // A write pushed in this cycle is already in the list as the older one,
      // and a write still on offer is younger.
      if ((!arvalid || arready) && !rd_waiting_ar() && (tb_rd_inflight < AXI_READS) &&
          !wr_outstanding_to(maddr)) begin
        direct_expect_id = id;
      end else if (wr_outstanding_to(maddr)) begin
        n_hazard_waits++;
      end
      rd_ops[id] = r;
      $display("TRACE %0d act seq %0d id %0h addr %h hit %0d slot %0d haz %0d", cycle, r.seq, id, maddr, dut.u_wr.o_act_ws_hit, dut.u_wr.o_act_ws_slot, dut.u_rd.act_hazard);
      trk_busy[act.trk] = 1'b1;
      n_act_rd++;
    end

    if (br_fire) begin
      rd_op_t r;
      int id = rd_id(1'b1, int'(br_idx));
      r.is_blk = 1'b1;
      r.seq = seq_next++;
      r.maddr = longint'(br_addr);
      r.line = line_addr_t'(br_addr >> 6);
      r.expect_data = ref_get(r.maddr);
      r.loaded = 1'b0;
      r.beats = 0;
      r.pois = '0;
      r.last_r = -1;
      r.r_done = 1'b0;
      rd_ops[id] = r;
      $display("TRACE %0d br seq %0d id %0h addr %h hit %0d slot %0d haz %0d", cycle, r.seq, id, r.maddr, dut.u_wr.o_br_ws_hit, dut.u_wr.o_br_ws_slot, dut.u_rd.br_hazard);
      blk_rd_busy[br_idx] = 1'b1;
      br_hold = 1'b0;
      n_blk_rd++;
    end

    // AW loaded: in acceptance order, after older reads and writes finish
    if (aw_new) begin
      int k = -1;
      foreach (wr_ops[i]) begin
        if (!wr_ops[i].aw_loaded) begin
          k = i;
          break;
        end
      end
      if (k < 0) begin
        fail("AW with no write waiting");
      end else begin
        if (int'(awid) != wr_ops[k].id || longint'(awaddr) != wr_ops[k].maddr)
          fail("AW out of acceptance order");
        foreach (rd_ops[id]) begin
          if (rd_ops[id].maddr == wr_ops[k].maddr && rd_ops[id].seq < wr_ops[k].seq)
            fail("write issued before an older read's last beat");
        end
        foreach (rd_retired[i]) begin
          if (rd_retired[i].maddr == wr_ops[k].maddr && rd_retired[i].seq < wr_ops[k].seq &&
              rd_retired[i].last_r >= cycle)
            fail("write issued in the cycle of an older read's last beat");
        end
        for (int i = 0; i < k; i++) begin
          if (wr_ops[i].maddr == wr_ops[k].maddr && !wr_ops[i].b_done)
            fail("write issued before an older write's B");
        end
        wr_ops[k].aw_loaded = 1'b1;
        $display("TRACE %0d AW seq %0d id %0h addr %h", cycle, wr_ops[k].seq, wr_ops[k].id, wr_ops[k].maddr);
        tb_wr_inflight++;
        if (tb_wr_inflight > AXI_WRITES) fail("writes in flight above the limit");
      end
    end

    // Memory side handshakes
    if (ar_hs) begin
      sl_rd_t s;
      s.id = int'(arid);
      s.maddr = longint'(araddr);
      s.data = mem_get(s.maddr);
      s.ready_at = cycle + $urandom_range(1, rd_lat_max);
      s.beat = 0;
      sl_rd.push_back(s);
    end

    if (aw_hs) begin
      sl_aw_t a;
      a.id = int'(awid);
      a.maddr = longint'(awaddr);
      sl_aw.push_back(a);
    end

    if (w_hs) begin
      int k = -1;
      // W beats follow the acceptance order
      for (int i = 0; i < wr_ops.size(); i++) begin
        if (wr_ops[i].w_beats < 2) begin
          k = i;
          break;
        end
      end
      if (k < 0) begin
        fail("W beat with no write");
      end else begin
        int bt = wr_ops[k].w_beats;
        if (wdata != wr_ops[k].data[bt*256+:256]) fail("W data");
        if (wstrb != wr_ops[k].strb[bt*32+:32]) fail("W strobes");
        if (wuser != wr_ops[k].poison[bt]) fail("W poison");
        if (wlast != (bt == 1)) fail("WLAST");
        wr_ops[k].w_beats++;
      end
      sl_w_cur.data[sl_w_beat*256+:256] = wdata;
      sl_w_cur.strb[sl_w_beat*32+:32]   = wstrb;
      sl_w_beat++;
      if (sl_w_beat == 2) begin
        sl_w.push_back(sl_w_cur);
        sl_w_beat = 0;
      end
    end

    while (sl_aw.size() > 0 && sl_w.size() > 0) begin
      sl_b_t  b;
      sl_aw_t a = sl_aw.pop_front();
      sl_w_t  d = sl_w.pop_front();
      b.id = a.id;
      b.maddr = a.maddr;
      b.data = d.data;
      b.strb = d.strb;
      b.ready_at = cycle + $urandom_range(1, b_lat_max);
      sl_b.push_back(b);
    end

    if (r_hs) begin
      int id = int'(rid);
      if (last_r_id >= 0 && last_r_id != id && sl_rd[r_cur].beat == 1) n_interleaved++;
      last_r_id = id;
      if (rd_ops.exists(id)) begin
        int bt = sl_rd[r_cur].beat;
        rd_ops[id].pois[bt] = ruser || rresp[1];
        if (bt == 1) begin
          rd_ops[id].last_r = cycle;
          rd_ops[id].r_done = 1'b1;
        end
      end else begin
        fail("R for a read the bench did not ask for");
      end
      if (sl_rd[r_cur].beat == 1) begin
        sl_rd.delete(r_cur);
      end else begin
        sl_rd[r_cur].beat = 1;
      end
      r_cur = -1;
    end

    if (b_hs) begin
      int id = int'(bid);
      int k = oldest_wr_of_id(id);
      sl_b_t b = sl_b[b_cur];
      $display("TRACE %0d B id %0h addr %h", cycle, id, b.maddr);
      mem[b.maddr] = merge(mem_get(b.maddr), b.data, b.strb);
      if (k < 0) begin
        fail("B for no write");
      end else begin
        wr_ops[k].b_done = 1'b1;
        tb_wr_inflight--;
        if (bresp[1]) begin
          exp_errs.push_back('{kind: ERR_MEMORY, addr: line_addr_t'(wr_ops[k].maddr >> 6)});
          n_berr++;
        end
        if (wr_ops[k].is_blk) bw_done_expect = id - 64;
      end
      sl_b.delete(b_cur);
      b_cur = -1;
    end

    // Read data to the clients
    if (lr_valid && brd_valid) fail("line and block data in one cycle");
    if (lr_valid || brd_valid) begin
      rd_beat_t d = lr_valid ? lr : brd;
      int id = rd_id(brd_valid, int'(d.idx));
      if (!rd_ops.exists(id)) begin
        fail($sformatf("read data for idle ID %0h", id));
      end else begin
        int bt = rd_ops[id].beats;
        if (d.beat != 1'(bt)) fail("beat index");
        if (d.data != rd_ops[id].expect_data[bt*256+:256])
          fail($sformatf("read data %0h beat %0d: ordering or routing", id, bt));
        if (d.poison != rd_ops[id].pois[bt]) fail("read poison");
        rd_ops[id].beats++;
        if (bt == 1) begin
          if (rd_ops[id].pois != '0) begin
            exp_errs.push_back('{kind: ERR_POISON, addr: rd_ops[id].line});
            n_poison++;
            pois_next = 1;
          end
          rd_retired.push_back(rd_ops[id]);
          rd_ops.delete(id);
          tb_rd_inflight--;
          if (id >= 64) blk_rd_busy[id-64] = 1'b0;
          else trk_busy[id] = 1'b0;
        end
      end
    end

    // Error events, matched against the expected list
    if (err.valid) begin
      int k = -1;
      err_seen++;
      foreach (exp_errs[i]) begin
        if (exp_errs[i].kind == err.kind && exp_errs[i].addr == err.addr) begin
          k = i;
          break;
        end
      end
      if (k < 0) fail($sformatf("unexpected error event %s %0h", err.kind.name(), err.addr));
      else exp_errs.delete(k);
    end

    pois_due = pois_next;
    mem_due  = mem_due2;
    mem_due2 = int'(b_hs && bresp[1]);

    // Retire writes whose B is in and whose W went out
    while (wr_ops.size() > 0 && wr_ops[0].b_done && wr_ops[0].w_beats == 2) begin
      void'(wr_ops.pop_front());
    end
    while (rd_retired.size() > 0 && rd_retired[0].last_r < cycle - 4) begin
      void'(rd_retired.pop_front());
    end

    arvalid_q = arvalid;
    ar_hs_q = ar_hs;
    arid_q = arid;
    araddr_q = araddr;
    awvalid_q = awvalid;
    aw_hs_q = aw_hs;
    awid_q = awid;
    awaddr_q = awaddr;
    wvalid_q = wvalid;
    w_hs_q = w_hs;
    wdata_q = wdata;
    wstrb_q = wstrb;
    wlast_q = wlast;
    wuser_q = wuser;
  endtask

  // Reset of the home and the memory model together
  task automatic reset_all(int cycles);
    rst_n = 1'b0;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      act = '0;
      lw_valid = 1'b0;
      bw_valid = 1'b0;
      br_valid = 1'b0;
      rvalid = 1'b0;
      bvalid = 1'b0;
      arready = 1'b1;
      awready = 1'b1;
      wready = 1'b1;
      #1;
      if (i > 0) begin
        if (lw_ready || bw_ready || br_ready || rready || bready) fail("a ready is high in reset");
        if (arvalid || awvalid || wvalid) fail("a valid is high in reset");
      end
      cycle++;
    end
    // Everything in flight is gone; the reference follows the memory
    rd_ops.delete();
    rd_retired.delete();
    wr_ops.delete();
    sl_rd.delete();
    sl_aw.delete();
    sl_w.delete();
    sl_b.delete();
    sl_w_beat = 0;
    r_cur = -1;
    b_cur = -1;
    ref_mem = mem;
    exp_errs.delete();
    pois_due = 0;
    mem_due = 0;
    mem_due2 = 0;
    lw_hold = 1'b0;
    bw_hold = 1'b0;
    br_hold = 1'b0;
    trk_busy = '0;
    blk_rd_busy = '0;
    tb_rd_inflight = 0;
    tb_wr_inflight = 0;
    arvalid_q = 1'b0;
    awvalid_q = 1'b0;
    wvalid_q = 1'b0;
    direct_expect_id = -1;
    bw_done_expect = -1;
    room_wait = 0;
    rst_n = 1'b1;
  endtask

  // A line read in the first cycle after reset is on AR in the next one
  task automatic first_cycle_read(int trk);
    act = '0;
    act.valid = 1'b1;
    act.mem_rd = 1'b1;
    act.trk = trk_t'(trk);
    act.addr = {39'(trk * 77 + 5), 3'd5};
    arready = 1'b1;
    #1;
    observe();
    cycle++;
    if (direct_expect_id != trk) fail("first-cycle read not expected on AR");
    run(1);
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

  task automatic drain();
    stim_on = 1'b0;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    for (
        int i = 0;
        i < 5000 && (rd_ops.size() + wr_ops.size() > 0 || lw_hold || bw_hold || br_hold);
        i++
    ) begin
      run(1);
    end
    run(10);
    if (rd_ops.size() != 0) fail($sformatf("%0d reads never finished", rd_ops.size()));
    if (wr_ops.size() != 0) fail($sformatf("%0d writes never finished", wr_ops.size()));
    if (details_may_drop) begin
      details_dropped += exp_errs.size();
      exp_errs.delete();
    end else if (exp_errs.size() != 0) begin
      fail($sformatf("%0d error events missing", exp_errs.size()));
    end
    stim_on = 1'b1;
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    act = '0;
    lw = '0;
    lw_valid = 1'b0;
    bw_valid = 1'b0;
    br_valid = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;

    reset_all(4);

    first_cycle_read(3);
    drain();

    // Random traffic with hazards, phases of back-pressure
    run(3000);
    ar_ready_pct = 20;
    aw_ready_pct = 30;
    w_ready_pct  = 30;
    rd_lat_max   = 150;
    run(3000);
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    rd_lat_max = 8;
    b_lat_max = 8;
    act_pct = 45;
    lw_pct = 40;
    run(3000);
    drain();

    // Error bursts that overrun the detail queue: details may be lost, counts
    // may not
    poison_pct = 100;
    berr_pct = 100;
    lw_pct = 60;
    bw_pct = 30;
    rd_lat_max = 8;
    b_lat_max = 150;
    wr_far = 1'b1;
    details_may_drop = 1'b1;
    run(2000);
    drain();
    details_may_drop = 1'b0;
    wr_far = 1'b0;
    poison_pct = 3;
    berr_pct = 3;
    lw_pct = 40;
    bw_pct = 10;

    // Reset in mid-traffic, then more traffic
    ar_ready_pct = 70;
    aw_ready_pct = 70;
    w_ready_pct = 70;
    rd_lat_max = 60;
    b_lat_max = 60;
    run(1500);
    reset_all(3);
    first_cycle_read(7);
    run(3000);
    drain();

    $display("reads %0d line, %0d block; writes %0d line, %0d block", n_act_rd, n_blk_rd, n_lw,
             n_bw);
    $display("direct AR checks %0d, reads behind writes %0d, interleaved R %0d", n_direct_checked,
             n_hazard_waits, n_interleaved);
    $display("writes pushed behind an older access to their address %0d", n_push_behind);
    $display("poisoned reads %0d, write errors %0d, error events %0d", n_poison, n_berr, err_seen);
    $display("cycles counting both error types %0d, details dropped %0d", n_both_cnt,
             details_dropped);
    if (n_direct_checked < 50 || n_hazard_waits < 20 || n_interleaved < 20 || n_poison < 5 ||
        n_berr < 5 || n_blk_rd < 100 || n_bw < 100 || n_both_cnt < 10 || n_push_behind < 20)
      fail("coverage of the random run too thin");
    // The small build, with 8 writes in flight, seldom outpaces the queue
    if (AXI_WRITES >= 16 && details_dropped < 1)
      fail("coverage of the random run too thin");
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL errors=%0d", errors);
    $finish;
  end

endmodule
