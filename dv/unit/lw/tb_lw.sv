// Line writes from the data buffer through the memory master: the push
// rate, the hand-off at the push, and same-line ordering behind a pushed
// write, checked against a reference memory kept in issue order.
`timescale 1ns / 1ps

module tb_lw
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS     = FULL_AGENTS,
    parameter int unsigned TRACKERS   = FULL_TRACKERS,
    parameter int unsigned AXI_READS  = FULL_AXI_READS,
    parameter int unsigned AXI_WRITES = FULL_AXI_WRITES
);

  localparam int LINE_POOL = (TRACKERS > 16) ? 12 : 5;
  localparam int CREDITS = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------
  logic                       alloc_valid;
  trk_t                       alloc_trk;
  act_t                       act;
  logic                       dat_in_valid;
  dat_msg_t                   dat_in;
  logic      [  TRACKERS-1:0] dat_expect;
  logic                       io_wr_valid;
  trk_t                       io_wr_trk;
  logic                       io_wr_beat;
  beat_t                      io_wr_data;
  strb_t                      io_wr_strb;
  logic                       io_wr_last;
  logic                       io_rd_ready;
  logic                       io_rd_data_valid;
  beat_t                      io_rd_data;
  logic                       io_rd_poison;
  logic                       amo_rd_ready;
  logic                       amo_rd_data_valid;
  beat_t                      amo_rd_data;
  logic                       amo_rd_poison;
  logic                       amo_res_ready;
  logic                       lw_valid;
  logic                       lw_ready;
  line_wr_t                   lw;
  logic                       lr_valid;
  rd_beat_t                   lr;
  logic                       out_valid;
  logic                       out_ready;
  dat_msg_t                   out;
  logic      [    AGENTS-1:0] out_crd;
  logic      [  TRACKERS-1:0] evt_full;
  logic      [  TRACKERS-1:0] evt_wr;
  err_evt_t                   data_err;
  err_cnt_t                   data_err_cnt;
  logic                       br_ready;
  logic                       brd_valid;
  rd_beat_t                   brd;
  logic                       bw_ready;
  logic                       bw_done_valid;
  logic      [           5:0] bw_done_idx;
  logic                       awvalid;
  logic                       awready;
  logic      [  AXI_ID_W-1:0] awid;
  axi_addr_t                  awaddr;
  logic      [           7:0] awlen;
  logic      [           2:0] awsize;
  logic      [           1:0] awburst;
  logic                       wvalid;
  logic                       wready;
  logic      [AXI_DATA_W-1:0] wdata;
  logic      [AXI_STRB_W-1:0] wstrb;
  logic                       wlast;
  logic                       wuser;
  logic                       bvalid;
  logic                       bready;
  logic      [  AXI_ID_W-1:0] bid;
  logic                       arvalid;
  logic                       arready;
  logic      [  AXI_ID_W-1:0] arid;
  axi_addr_t                  araddr;
  logic      [           7:0] arlen;
  logic      [           2:0] arsize;
  logic      [           1:0] arburst;
  logic                       rvalid;
  logic                       rready;
  logic                       axim_rready;
  logic                       lr_hold;
  logic                       dat_in_hold;
  logic      [  AXI_ID_W-1:0] rid;
  logic      [AXI_DATA_W-1:0] rdata;
  logic                       rlast;
  err_evt_t                   axim_err;
  err_cnt_t                   axim_err_cnt;

  pvh_data #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS)
  ) u_data (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_trk        (alloc_trk),
      .i_keep_valid       (1'b0),
      .i_keep_trk         ('0),
      .i_act              (act),
      .i_lr_valid         (lr_valid),
      .i_lr               (lr),
      .o_lr_hold          (lr_hold),
      .o_dat_in_hold      (dat_in_hold),
      .i_dat_in_valid     (dat_in_valid),
      .i_dat_in           (dat_in),
      .i_dat_expect       (dat_expect),
      .i_dat_drop         (1'b0),
      .i_io_wr_valid      (io_wr_valid),
      .i_io_wr_trk        (io_wr_trk),
      .i_io_wr_beat       (io_wr_beat),
      .i_io_wr_data       (io_wr_data),
      .i_io_wr_strb       (io_wr_strb),
      .i_io_wr_last       (io_wr_last),
      .i_io_rd_valid      (1'b0),
      .o_io_rd_ready      (io_rd_ready),
      .i_io_rd_trk        ('0),
      .i_io_rd_beat       (1'b0),
      .o_io_rd_data_valid (io_rd_data_valid),
      .o_io_rd_data       (io_rd_data),
      .o_io_rd_poison     (io_rd_poison),
      .i_amo_rd_valid     (1'b0),
      .o_amo_rd_ready     (amo_rd_ready),
      .i_amo_rd_trk       ('0),
      .i_amo_rd_beat      (1'b0),
      .o_amo_rd_data_valid(amo_rd_data_valid),
      .o_amo_rd_data      (amo_rd_data),
      .o_amo_rd_poison    (amo_rd_poison),
      .i_amo_wr_valid     (1'b0),
      .i_amo_wr_trk       ('0),
      .i_amo_wr_dword     ('0),
      .i_amo_wr_en        (1'b0),
      .i_amo_wr_data      ('0),
      .i_amo_res_valid    (1'b0),
      .o_amo_res_ready    (amo_res_ready),
      .i_amo_res          ('0),
      .o_lw_valid         (lw_valid),
      .i_lw_ready         (lw_ready),
      .o_lw               (lw),
      .o_dat_out_valid    (out_valid),
      .i_dat_out_ready    (out_ready),
      .o_dat_out          (out),
      .i_dat_out_crd      (out_crd),
      .o_evt_full         (evt_full),
      .o_evt_wr           (evt_wr),
      .o_err              (data_err),
      .o_err_cnt          (data_err_cnt)
  );

  // R is held off as pvh_top does it
  assign rready = axim_rready && !lr_hold;

  pvh_axim #(
      .TRACKERS  (TRACKERS),
      .AXI_READS (AXI_READS),
      .AXI_WRITES(AXI_WRITES)
  ) u_axim (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_act          (act),
      .i_lw_valid     (lw_valid),
      .o_lw_ready     (lw_ready),
      .i_lw           (lw),
      .o_lr_valid     (lr_valid),
      .o_lr           (lr),
      .i_br_valid     (1'b0),
      .o_br_ready     (br_ready),
      .i_br_addr      ('0),
      .i_br_idx       ('0),
      .o_brd_valid    (brd_valid),
      .o_brd          (brd),
      .i_bw_valid     (1'b0),
      .o_bw_ready     (bw_ready),
      .i_bw_addr      ('0),
      .i_bw_idx       ('0),
      .i_bw_strb      ('0),
      .i_bw_data      ('0),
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
      .i_bresp        (AXI_RESP_OKAY),
      .o_arvalid      (arvalid),
      .i_arready      (arready),
      .o_arid         (arid),
      .o_araddr       (araddr),
      .o_arlen        (arlen),
      .o_arsize       (arsize),
      .o_arburst      (arburst),
      .i_rvalid       (rvalid && !lr_hold),
      .o_rready       (axim_rready),
      .i_rid          (rid),
      .i_rdata        (rdata),
      .i_rresp        (AXI_RESP_OKAY),
      .i_rlast        (rlast),
      .i_ruser        (1'b0),
      .o_err          (axim_err),
      .o_err_cnt      (axim_err_cnt)
  );

  // ---------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------
  int errors = 0;
  longint cycle = 0;
  longint seq_next = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 25) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic logic [511:0] rand512();
    logic [511:0] v;
    for (int i = 0; i < 16; i++) v[i*32+:32] = $urandom;
    return v;
  endfunction

  function automatic logic [511:0] init_line(longint unsigned maddr);
    logic [511:0] v;
    for (int i = 0; i < 16; i++) v[i*32+:32] = 32'(maddr * 40503) ^ 32'(i * 2654435761);
    return v;
  endfunction

  function automatic logic [511:0] merge(logic [511:0] old, logic [511:0] data, logic [63:0] strb);
    for (int b = 0; b < 64; b++) if (strb[b]) old[b*8+:8] = data[b*8+:8];
    return old;
  endfunction

  // Reference memory in issue order, and the memory behind the AXI port
  logic [511:0] ref_mem[longint unsigned];
  logic [511:0] mem[longint unsigned];

  function automatic logic [511:0] ref_get(longint unsigned a);
    return ref_mem.exists(a) ? ref_mem[a] : init_line(a);
  endfunction

  function automatic logic [511:0] mem_get(longint unsigned a);
    return mem.exists(a) ? mem[a] : init_line(a);
  endfunction

  // ---------------------------------------------------------------------
  // Tracker operations: a write-back (PUTX), an I/O write, a memory read
  // sent to an agent
  // ---------------------------------------------------------------------
  typedef enum int {
    K_PUTX,
    K_IO_WR,
    K_READ
  } kind_e;

  typedef enum int {
    P_ALLOC,
    P_ACT,
    P_DATA0,
    P_DATA1,
    P_WAIT,
    P_DONE
  } phase_e;

  typedef struct {
    kind_e        kind;
    int           trk;
    line_addr_t   line;
    int           agent;
    logic [511:0] data;
    logic [63:0]  strb;
    bit           data_first;   // DATA in before the decision
    bit [1:0]     io_beats;     // beats an I/O write sends
    phase_e       phase;
    longint       next_at;
    int           gap_max;
    logic [511:0] expect_data;  // a read: the line at its decision
    int           out_beats;
    longint       push_at;
    longint       done_at;
  } op_t;

  op_t ops[int];  // by operation number, in start order
  int op_next = 0;
  int free_trk[$];
  bit trk_busy[TRACKERS];
  int wr_active[longint unsigned];  // writes not yet handed off, per line
  int rd_active[longint unsigned];  // reads not yet delivered, per line
  int op_of_trk[TRACKERS];  // operation number

  // Per-cycle port use
  bit alloc_used;
  bit act_used;
  bit dat_used;
  bit io_used;
  int io_owner = -1;
  longint io_idle_at = -1;  // the cycle after a transfer's last beat

  // Statistics and phase results
  int n_putx = 0;
  int n_io = 0;
  int n_read = 0;
  int n_push = 0;
  int n_war = 0;
  int n_raw = 0;
  int n_waw = 0;
  int n_hold_used = 0;
  bit hold_acts = 1'b0;  // decisions held back
  longint push_cycles[$];

  function automatic longint unsigned maddr_of(line_addr_t line);
    return longint'(line_byte_addr(line));
  endfunction

  function automatic line_addr_t pick_line(int pool);
    if (pool > 0 && $urandom_range(0, 9) < 8) begin
      return {39'(64'h40 + 64'($urandom_range(0, pool - 1))), 3'($urandom_range(0, 7))};
    end
    return {39'(64'h100000 + 64'($urandom_range(0, 32'hFFFFF))), 3'($urandom_range(0, 7))};
  endfunction

  // A new operation on a free tracker: its number, or -1 when none is free
  function automatic int start_op(kind_e kind, line_addr_t line, int gap_max, bit data_first);
    op_t o;
    longint unsigned a = maddr_of(line);
    if (free_trk.size() == 0) return -1;
    o.kind = kind;
    o.trk = free_trk.pop_front();
    o.line = line;
    o.agent = $urandom_range(0, AGENTS - 1);
    o.data = rand512();
    o.strb = '1;
    o.data_first = data_first;
    o.io_beats = 2'b11;
    if (kind == K_IO_WR) begin
      int shape = $urandom_range(0, 3);
      o.io_beats = (shape == 0) ? 2'b01 : (shape == 1) ? 2'b10 : 2'b11;
      o.strb = {$urandom, $urandom};
      if (shape == 3) o.strb = '1;
      if (!o.io_beats[0]) o.strb[31:0] = '0;
      if (!o.io_beats[1]) o.strb[63:32] = '0;
      if (o.strb == '0) o.strb[0] = 1'b1;
      if (o.strb[31:0] == '0) o.io_beats[0] = 1'b0;
      if (o.strb[63:32] == '0) o.io_beats[1] = 1'b0;
    end
    o.phase = P_ALLOC;
    o.next_at = cycle;
    o.gap_max = gap_max;
    o.out_beats = 0;
    o.push_at = -1;
    o.done_at = -1;
    trk_busy[o.trk] = 1'b1;
    op_of_trk[o.trk] = op_next;
    if (kind == K_READ) begin
      rd_active[a] = (rd_active.exists(a) ? rd_active[a] : 0) + 1;
      n_read++;
    end else begin
      wr_active[a] = (wr_active.exists(a) ? wr_active[a] : 0) + 1;
    end
    ops[op_next] = o;
    op_next++;
    return op_next - 1;
  endfunction

  function automatic bit line_write_active(line_addr_t line);
    longint unsigned a = maddr_of(line);
    return wr_active.exists(a) && (wr_active[a] > 0);
  endfunction

  function automatic int gap(int gap_max);
    return (gap_max == 0) ? 1 : 1 + $urandom_range(0, gap_max);
  endfunction

  // ---------------------------------------------------------------------
  // AXI memory: reads return memory as it stands at each R beat, and a
  // write changes memory at its B, so a read issued too early sees old data
  // ---------------------------------------------------------------------
  typedef struct {
    int              id;
    longint unsigned maddr;
    longint          ready_at;
    int              beat;
  } sl_rd_t;

  typedef struct {
    int              id;
    longint unsigned maddr;
    logic [511:0]    data;
    logic [63:0]     strb;
    longint          ready_at;
  } sl_b_t;

  sl_rd_t sl_rd[$];
  int sl_aw_id[$];
  longint unsigned sl_aw_addr[$];
  logic [511:0] sl_w_data[$];
  logic [63:0] sl_w_strb[$];
  logic [511:0] w_cur_data;
  logic [63:0] w_cur_strb;
  int w_cur_beat = 0;
  sl_b_t sl_b[$];
  int r_cur = -1;
  int b_cur = -1;

  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int out_ready_pct = 100;
  int rd_lat_min = 20;
  int rd_lat_max = 20;
  int b_lat_min = 20;
  int b_lat_max = 20;
  bit aw_hold = 1'b0;  // AWREADY and WREADY held low
  int crd_owed[AGENTS];
  longint crd_back_at[AGENTS][$];

  // Ordering monitor, in issue order: a write is issued at its push, a
  // read at its decision, and a push counts as older in a shared cycle
  typedef struct {
    longint          seq;
    int              id;
    longint unsigned maddr;
    logic [511:0]    data;
    logic [63:0]     strb;
    bit              aw_done;
    int              w_beats;
    bit              b_done;
  } mwr_t;

  typedef struct {
    longint          seq;
    longint unsigned maddr;
    bit              ar_done;
    bit              done;
  } mrd_t;

  mwr_t mwr[$];
  mrd_t mrd[int];
  logic awvalid_q = 1'b0;
  logic aw_hs_q = 1'b0;
  logic arvalid_q = 1'b0;
  logic ar_hs_q = 1'b0;

  // ---------------------------------------------------------------------
  // Drive: every input for the coming cycle
  // ---------------------------------------------------------------------
  task automatic drive();
    alloc_valid = 1'b0;
    alloc_trk = '0;
    act = '0;
    dat_in_valid = 1'b0;
    dat_in = '0;
    io_wr_valid = 1'b0;
    io_wr_trk = '0;
    io_wr_beat = 1'b0;
    io_wr_data = '0;
    io_wr_strb = '0;
    io_wr_last = 1'b0;
    alloc_used = 1'b0;
    act_used = 1'b0;
    dat_used = 1'b0;
    io_used = 1'b0;

    arready = ($urandom_range(0, 99) < ar_ready_pct);
    awready = !aw_hold && ($urandom_range(0, 99) < aw_ready_pct);
    wready = !aw_hold && ($urandom_range(0, 99) < w_ready_pct);
    out_ready = ($urandom_range(0, 99) < out_ready_pct);

    // Agents return a DATA out credit a few cycles after each beat
    out_crd = '0;
    for (int a = 0; a < AGENTS; a++) begin
      while (crd_back_at[a].size() > 0 && crd_back_at[a][0] <= cycle) begin
        void'(crd_back_at[a].pop_front());
        crd_owed[a]++;
      end
      if (crd_owed[a] > 0) begin
        out_crd[a] = 1'b1;
        crd_owed[a]--;
      end
    end

    // R: a ready read, at random among IDs, beats of one ID in order
    if (r_cur < 0) begin
      int cands[$];
      for (int i = 0; i < sl_rd.size(); i++) begin
        bit older = 1'b0;
        for (int j = 0; j < i; j++) if (sl_rd[j].id == sl_rd[i].id) older = 1'b1;
        if (!older && sl_rd[i].ready_at <= cycle) cands.push_back(i);
      end
      if (cands.size() > 0) begin
        r_cur = cands[$urandom_range(0, cands.size()-1)];
      end
    end
    rvalid = (r_cur >= 0);
    if (r_cur >= 0) begin
      rid   = AXI_ID_W'(sl_rd[r_cur].id);
      rdata = mem_get(sl_rd[r_cur].maddr) [sl_rd[r_cur].beat*256+:256];
      rlast = (sl_rd[r_cur].beat == 1);
    end

    // B, in order per ID
    if (b_cur < 0) begin
      int cands[$];
      for (int i = 0; i < sl_b.size(); i++) begin
        bit older = 1'b0;
        for (int j = 0; j < i; j++) if (sl_b[j].id == sl_b[i].id) older = 1'b1;
        if (!older && sl_b[i].ready_at <= cycle) cands.push_back(i);
      end
      if (cands.size() > 0) b_cur = cands[$urandom_range(0, cands.size()-1)];
    end
    bvalid = (b_cur >= 0);
    if (b_cur >= 0) bid = AXI_ID_W'(sl_b[b_cur].id);

    if (!rst_n) return;

    // Operations, oldest first, each using one shared port a cycle
    foreach (ops[i]) begin
      if (ops[i].phase != P_DONE && ops[i].next_at <= cycle) step_op(i);
    end
  endtask

  task automatic step_op(int i);
    op_t o = ops[i];
    case (o.phase)
      P_ALLOC: begin
        if (alloc_used) return;
        alloc_used = 1'b1;
        alloc_valid = 1'b1;
        alloc_trk = trk_t'(o.trk);
        dat_expect[o.trk] = (o.kind == K_PUTX);
        // The slot is cleared in the next cycle
        ops[i].next_at = cycle + 2;
        ops[i].phase = (o.kind == K_PUTX && o.data_first) ? P_DATA0 : P_ACT;
      end
      P_ACT: begin
        if (act_used || hold_acts) return;
        // A read waits until the line's writes are handed off
        if (o.kind == K_READ && line_write_active(o.line)) return;
        act_used  = 1'b1;
        act.valid = 1'b1;
        act.trk   = trk_t'(o.trk);
        act.addr  = o.line;
        act.src   = agent_t'(o.agent);
        act.txn   = txn_t'($urandom);
        case (o.kind)
          K_PUTX:  act.wr_cond = WR_FULL;
          K_IO_WR: act.wr_cond = WR_IO;
          default: begin
            act.mem_rd = 1'b1;
            act.send_valid = 1'b1;
            act.send_op = DAT_DATA_E;
            ops[i].expect_data = ref_get(maddr_of(o.line));
            if (!mrd.exists(o.trk) || mrd[o.trk].done) begin
              mrd[o.trk] = '{seq: seq_next, maddr: maddr_of(o.line), ar_done: 0, done: 0};
            end else begin
              fail($sformatf("tracker %0d reads again before its last beat", o.trk));
            end
          end
        endcase
        ops[i].next_at = cycle + gap(o.gap_max);
        if (o.kind == K_READ) ops[i].phase = P_WAIT;
        else if (o.kind == K_PUTX && o.data_first) ops[i].phase = P_WAIT;
        else ops[i].phase = P_DATA0;
      end
      P_DATA0, P_DATA1: begin
        int beat = (o.phase == P_DATA1) ? 1 : 0;
        if (o.kind == K_PUTX) begin
          if (dat_used || dat_in_hold) return;
          dat_used = 1'b1;
          dat_in_valid = 1'b1;
          dat_in.op = DAT_WB_DATA;
          dat_in.src = agent_t'(o.agent);
          dat_in.trk = trk_t'(o.trk);
          dat_in.beat = 1'(beat);
          dat_in.data = o.data[beat*256+:256];
        end else begin
          // One I/O transfer holds the port until its last beat, and the
          // next one starts a cycle later at the earliest
          if (io_used || cycle == io_idle_at || (io_owner >= 0 && io_owner != o.trk)) return;
          if (!o.io_beats[beat]) begin
            ops[i].phase = (beat == 0) ? P_DATA1 : P_WAIT;
            return;
          end
          io_owner = o.trk;
          io_used = 1'b1;
          io_wr_valid = 1'b1;
          io_wr_trk = trk_t'(o.trk);
          io_wr_beat = 1'(beat);
          io_wr_data = o.data[beat*256+:256];
          io_wr_strb = o.strb[beat*32+:32];
          io_wr_last = (beat == 1) || !o.io_beats[1];
          if (io_wr_last) begin
            io_owner   = -1;
            io_idle_at = cycle + 1;
          end
        end
        ops[i].next_at = cycle + ((o.gap_max == 0) ? 1 : $urandom_range(1, 3));
        if (beat == 0) ops[i].phase = P_DATA1;
        else if (o.kind == K_PUTX && o.data_first) ops[i].phase = P_ACT;
        else ops[i].phase = P_WAIT;
      end
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------------
  // Observe: the handshakes of this cycle, checked and applied
  // ---------------------------------------------------------------------
  logic [TRACKERS-1:0] evt_wr_due = '0;

  task automatic observe();
    bit push = lw_valid && lw_ready;
    bit ar_hs = arvalid && arready;
    bit aw_hs = awvalid && awready;
    bit w_hs = wvalid && wready;
    bit r_hs = rvalid && rready;
    bit b_hs = bvalid && bready;
    bit ar_new = arvalid && (!arvalid_q || ar_hs_q);
    bit aw_new = awvalid && (!awvalid_q || aw_hs_q);

    if (!rst_n) return;

    if (data_err.valid || axim_err.valid) fail("error event");
    if (data_err_cnt != '0 || axim_err_cnt != '0) fail("error count");
    if (u_data.u_lw.hold_valid_r) n_hold_used++;

    // Write events come exactly one cycle after the push
    if (evt_wr != evt_wr_due) fail($sformatf("write events %h, expected %h", evt_wr, evt_wr_due));
    for (int t = 0; t < TRACKERS; t++) begin
      if (evt_wr[t] && trk_busy[t]) begin
        int i = op_of_trk[t];
        longint unsigned a = maddr_of(ops[i].line);
        ops[i].phase   = P_DONE;
        ops[i].done_at = cycle;
        wr_active[a]--;
        dat_expect[t] = 1'b0;
        trk_busy[t]   = 1'b0;
        free_trk.push_back(t);
      end
    end
    evt_wr_due = '0;

    // Push: the line and the hand-off
    if (push) begin
      int t = int'(lw.trk);
      if (!trk_busy[t] || ops[op_of_trk[t]].kind == K_READ || ops[op_of_trk[t]].push_at >= 0) begin
        fail($sformatf("push for tracker %0d, which has no write", t));
      end else begin
        int i = op_of_trk[t];
        longint unsigned a = maddr_of(ops[i].line);
        if (longint'(lw.addr) != a) fail($sformatf("tracker %0d: push address %h", t, lw.addr));
        if (lw.strb != ops[i].strb) fail($sformatf("tracker %0d: push strobes %h", t, lw.strb));
        if (lw.poison != '0) fail($sformatf("tracker %0d: push poison", t));
        for (int b = 0; b < 64; b++) begin
          if (ops[i].strb[b] && lw.data[b*8+:8] != ops[i].data[b*8+:8])
            fail($sformatf("tracker %0d: push data byte %0d", t, b));
        end
        ops[i].push_at = cycle;
        evt_wr_due[t]  = 1'b1;
        push_cycles.push_back(cycle);
        n_push++;
        if (ops[i].kind == K_PUTX) n_putx++;
        else n_io++;
        foreach (mwr[k]) if (mwr[k].maddr == a && !mwr[k].b_done) n_waw++;
        foreach (mrd[id]) if (mrd[id].maddr == a && !mrd[id].done) n_war++;
        ref_mem[a] = merge(ref_get(a), lw.data, lw.strb);
        mwr.push_back('{seq: seq_next, id: t, maddr: a, data: lw.data, strb: lw.strb,
                      aw_done: 0, w_beats: 0, b_done: 0});
        seq_next++;
      end
    end

    // Reads issued this cycle take their order after the push
    if (act.valid && act.mem_rd) begin
      int t = int'(act.trk);
      mrd[t].seq = seq_next;
      foreach (mwr[k]) if (mwr[k].maddr == mrd[t].maddr && !mwr[k].b_done) n_raw++;
      seq_next++;
    end

    // AR: every older write to the line has its B
    if (ar_new) begin
      int id = int'(arid);
      if (id >= TRACKERS || !mrd.exists(id) || mrd[id].ar_done || mrd[id].done) begin
        fail($sformatf("AR for ID %0h, which has no read", id));
      end else begin
        if (longint'(araddr) != mrd[id].maddr) fail($sformatf("AR address of read %0h", id));
        foreach (mwr[k]) begin
          if (mwr[k].maddr == mrd[id].maddr && mwr[k].seq < mrd[id].seq && !mwr[k].b_done)
            fail($sformatf("read %0h issued before an older write's B", id));
        end
        mrd[id].ar_done = 1'b1;
      end
    end

    // AW: in push order, after the older accesses to the line are done
    if (aw_new) begin
      int k = -1;
      foreach (mwr[j]) begin
        if (!mwr[j].aw_done) begin
          k = j;
          break;
        end
      end
      if (k < 0) begin
        fail("AW with no write pushed");
      end else begin
        if (int'(awid) != mwr[k].id || longint'(awaddr) != mwr[k].maddr)
          fail("AW out of push order");
        for (int j = 0; j < k; j++) begin
          if (mwr[j].maddr == mwr[k].maddr && !mwr[j].b_done)
            fail("write issued before an older write's B");
        end
        foreach (mrd[id]) begin
          if (mrd[id].maddr == mwr[k].maddr && mrd[id].seq < mwr[k].seq && !mrd[id].done)
            fail($sformatf("write issued before the last beat of older read %0h", id));
        end
        mwr[k].aw_done = 1'b1;
      end
    end

    // Memory side
    if (ar_hs) begin
      sl_rd.push_back('{id: int'(arid), maddr: longint'(araddr),
                      ready_at: cycle + $urandom_range(rd_lat_min, rd_lat_max), beat: 0});
    end
    if (aw_hs) begin
      sl_aw_id.push_back(int'(awid));
      sl_aw_addr.push_back(longint'(awaddr));
    end
    if (w_hs) begin
      int k = -1;
      foreach (mwr[j]) begin
        if (mwr[j].w_beats < 2) begin
          k = j;
          break;
        end
      end
      if (k < 0) begin
        fail("W beat with no write pushed");
      end else begin
        int bt = mwr[k].w_beats;
        if (wdata != mwr[k].data[bt*256+:256] || wstrb != mwr[k].strb[bt*32+:32])
          fail("W data out of push order");
        if (wlast != (bt == 1) || wuser) fail("WLAST or WUSER");
        mwr[k].w_beats++;
      end
      w_cur_data[w_cur_beat*256+:256] = wdata;
      w_cur_strb[w_cur_beat*32+:32]   = wstrb;
      w_cur_beat++;
      if (w_cur_beat == 2) begin
        sl_w_data.push_back(w_cur_data);
        sl_w_strb.push_back(w_cur_strb);
        w_cur_beat = 0;
      end
    end
    while (sl_aw_id.size() > 0 && sl_w_data.size() > 0) begin
      sl_b.push_back('{id: sl_aw_id.pop_front(), maddr: sl_aw_addr.pop_front(),
                     data: sl_w_data.pop_front(), strb: sl_w_strb.pop_front(),
                     ready_at: cycle + $urandom_range(b_lat_min, b_lat_max)});
    end
    if (r_hs) begin
      int id = int'(rid);
      if (sl_rd[r_cur].beat == 1) begin
        if (mrd.exists(id)) begin
          mrd[id].done = 1'b1;
        end
        sl_rd.delete(r_cur);
      end else begin
        sl_rd[r_cur].beat = 1;
      end
      r_cur = -1;
    end
    if (b_hs) begin
      int k = -1;
      mem[sl_b[b_cur].maddr] =
          merge(mem_get(sl_b[b_cur].maddr), sl_b[b_cur].data, sl_b[b_cur].strb);
      foreach (mwr[j]) begin
        if (mwr[j].id == int'(bid) && mwr[j].aw_done && !mwr[j].b_done) begin
          k = j;
          break;
        end
      end
      if (k < 0) fail("B for no write");
      else mwr[k].b_done = 1'b1;
      sl_b.delete(b_cur);
      b_cur = -1;
    end

    // DATA out: a read's line as it stood at its decision
    if (out_valid && out_ready) begin
      int t = int'(out.trk);
      int a = int'(out.dst);
      crd_back_at[a].push_back(cycle + $urandom_range(1, 4));
      if (!trk_busy[t] || ops[op_of_trk[t]].kind != K_READ) begin
        fail($sformatf("DATA out for tracker %0d, which has no read", t));
      end else begin
        int i = op_of_trk[t];
        if (int'(out.beat) != ops[i].out_beats) fail($sformatf("tracker %0d: beat order", t));
        if (out.data != ops[i].expect_data[out.beat*256+:256])
          fail($sformatf(
               "tracker %0d beat %0d: read data is not the line at its decision", t, out.beat));
        if (int'(out.dst) != ops[i].agent || out.poison) fail("DATA out agent or poison");
        ops[i].out_beats++;
        if (ops[i].out_beats == 2) begin
          longint unsigned ad = maddr_of(ops[i].line);
          ops[i].phase   = P_DONE;
          ops[i].done_at = cycle;
          rd_active[ad]--;
          trk_busy[t] = 1'b0;
          free_trk.push_back(t);
        end
      end
    end

    // Retire what is finished
    while (mwr.size() > 0 && mwr[0].b_done && mwr[0].w_beats == 2) void'(mwr.pop_front());
    foreach (ops[i]) if (ops[i].phase == P_DONE && ops[i].done_at < cycle - 100) ops.delete(i);

    awvalid_q = awvalid;
    aw_hs_q   = aw_hs;
    arvalid_q = arvalid;
    ar_hs_q   = ar_hs;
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

  function automatic int ops_open();
    int n = 0;
    foreach (ops[i]) n += int'(ops[i].phase != P_DONE);
    return n;
  endfunction

  task automatic drain(int limit);
    int i = 0;
    while (i < limit && (ops_open() > 0 || mwr.size() > 0 || sl_b.size() > 0)) begin
      run(1);
      i++;
    end
    run(20);
    if (ops_open() != 0) begin
      fail($sformatf("%0d operations never finished", ops_open()));
      foreach (ops[i]) begin
        if (ops[i].phase != P_DONE)
          $display(
              "  open: %s tracker %0d line %h in %s since %0d",
              ops[i].kind.name(),
              ops[i].trk,
              ops[i].line,
              ops[i].phase.name(),
              ops[i].next_at
          );
      end
    end
    if (mwr.size() != 0) fail($sformatf("%0d writes never finished", mwr.size()));
  endtask

  // Every line written so far holds what the reference says
  task automatic check_memory();
    foreach (ref_mem[a]) begin
      if (mem_get(a) != ref_mem[a]) fail($sformatf("memory line %h differs from the reference", a));
    end
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      alloc_valid = 1'b0;
      act = '0;
      dat_in_valid = 1'b0;
      io_wr_valid = 1'b0;
      rvalid = 1'b0;
      bvalid = 1'b0;
      out_crd = '0;
      #1;
      if (i > 0 && (lw_valid || lw_ready || awvalid || wvalid || arvalid || out_valid))
        fail("a valid or ready is high in reset");
      cycle++;
    end
    free_trk.delete();
    for (int t = 0; t < TRACKERS; t++) begin
      free_trk.push_back(t);
      trk_busy[t] = 1'b0;
    end
    dat_expect = '0;
    for (int a = 0; a < AGENTS; a++) begin
      crd_owed[a] = CREDITS;
      crd_back_at[a].delete();
    end
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Phase 1: full slots armed one a cycle, memory always ready. The line
  // writer pushes every second cycle and W carries every push.
  // ---------------------------------------------------------------------
  task automatic phase_rate();
    int count = (TRACKERS > 48) ? 48 : TRACKERS - 2;
    longint first;
    longint last;
    int worst_gap = 0;
    longint w_beats = 0;
    longint w_cycles = 0;
    int guard = 0;
    bit all_in = 1'b0;
    rd_lat_min = 20;
    rd_lat_max = 20;
    b_lat_min  = 20;
    b_lat_max  = 30;
    push_cycles.delete();

    // All data in first, then the decisions back to back
    hold_acts = 1'b1;
    for (int i = 0; i < count; i++)
      void'(start_op(K_PUTX, {39'(64'h2000 + 64'(i)), 3'(i)}, 0, 1'b1));
    while (!all_in && guard < 10 * count) begin
      run(1);
      guard++;
      all_in = 1'b1;
      foreach (ops[i]) if (ops[i].phase != P_ACT && ops[i].phase != P_DONE) all_in = 1'b0;
    end
    if (!all_in) fail("rate phase: slots never filled");
    run(4);
    if (push_cycles.size() != 0) fail("rate phase: a line pushed before its decision");
    hold_acts = 1'b0;

    while (push_cycles.size() < count && guard < 20 * count) begin
      run(1);
      guard++;
      if (push_cycles.size() > 0) begin
        w_cycles++;
        w_beats += longint'(wvalid && wready);
      end
    end
    drain(2000);
    if (push_cycles.size() != count) begin
      fail($sformatf("rate phase: %0d of %0d lines pushed", push_cycles.size(), count));
      return;
    end
    first = push_cycles[0];
    last  = push_cycles[count-1];
    for (int i = 1; i < count; i++) begin
      int g = int'(push_cycles[i] - push_cycles[i-1]);
      if (g > worst_gap) worst_gap = g;
    end
    $display("METRIC lw_push_rate=%0.3f", real'(count - 1) / real'(last - first));
    $display("METRIC lw_push_worst_gap=%0d", worst_gap);
    $display("METRIC lw_w_beats_per_cycle=%0.3f", real'(w_beats) / real'(w_cycles));
    if (worst_gap > 2) fail($sformatf("rate phase: pushes %0d cycles apart at worst", worst_gap));
    check_memory();
  endtask

  // ---------------------------------------------------------------------
  // Phase 2: AW and W held low. Writes are handed off at the push until
  // the write-data FIFO is full; a read and a write of the same line
  // issued after the push see the pushed data and keep their order.
  // ---------------------------------------------------------------------
  task automatic wait_phase(int idx, phase_e phase, int limit);
    for (int i = 0; i < limit && ops[idx].phase != phase; i++) run(1);
  endtask

  function automatic int find_op(int trk);
    foreach (ops[i]) if (ops[i].trk == trk && ops[i].phase != P_DONE) return i;
    return -1;
  endfunction

  task automatic phase_hold();
    line_addr_t line = {39'(64'h3000), 3'd5};
    logic [511:0] first_data;
    logic [511:0] second_data;
    int w1;
    int r1;
    int w2;
    int r2;
    int t_w1;
    int t_r1;
    int t_w2;
    int t_r2;
    int others[$];
    longint release_at;
    aw_hold = 1'b1;
    b_lat_min = 5;
    b_lat_max = 15;
    rd_lat_min = 5;
    rd_lat_max = 15;

    // The first write is handed off with AW and W low
    w1 = start_op(K_PUTX, line, 0, 1'b0);
    t_w1 = ops[w1].trk;
    first_data = ops[w1].data;
    for (int i = 0; i < 40 && find_op(t_w1) >= 0; i++) run(1);
    if (find_op(t_w1) >= 0) fail("hold phase: the first write was not handed off");
    if (awvalid && awready) fail("hold phase: AW taken while held");

    // A read of the line, then a write of the line, both after the push
    r1   = start_op(K_READ, line, 0, 1'b0);
    t_r1 = ops[r1].trk;
    run(6);
    if (ops[r1].phase != P_WAIT) fail("hold phase: the read was not issued");
    w2 = start_op(K_PUTX, line, 0, 1'b0);
    t_w2 = ops[w2].trk;
    second_data = ops[w2].data;
    for (int i = 0; i < 40 && find_op(t_w2) >= 0; i++) run(1);
    if (find_op(t_w2) >= 0) fail("hold phase: the second write was not handed off");

    // A second read after the second push
    r2   = start_op(K_READ, line, 0, 1'b0);
    t_r2 = ops[r2].trk;
    run(6);

    // Two more writes fill the FIFO, the next waits in the output register
    // and the one after it in the holding register, without a hand-off
    for (int i = 0; i < 4; i++) begin
      others.push_back(ops[start_op(K_PUTX, {39'(64'h3100+64'(i)), 3'd1}, 0, 1'b0)].trk);
    end
    run(40);
    if (find_op(others[0]) >= 0 || find_op(others[1]) >= 0)
      fail("hold phase: a write with room in the FIFO was not handed off");
    if (find_op(others[2]) < 0 || find_op(others[3]) < 0)
      fail("hold phase: a write was handed off with the FIFO full");
    if (!u_data.u_lw.hold_valid_r)
      fail("hold phase: the next line was not read while the FIFO was full");
    if (find_op(t_r1) < 0 || find_op(t_r2) < 0)
      fail("hold phase: a read finished before its write's B");

    // Release AW and W: everything drains in order
    aw_hold = 1'b0;
    release_at = cycle;
    drain(3000);
    if (ref_get(maddr_of(line)) != merge(init_line(maddr_of(line)), second_data, '1))
      fail("hold phase: reference line");
    check_memory();
    if (mem_get(maddr_of(line)) != second_data)
      fail("hold phase: memory does not hold the second write");
    $display("hold phase: released at cycle %0d, first line %h..., read saw it", release_at,
             first_data[31:0]);
  endtask

  // ---------------------------------------------------------------------
  // Phase 3: random writes, I/O writes and reads on a few lines, with
  // back-pressure on every memory channel and on DATA out
  // ---------------------------------------------------------------------
  task automatic phase_random(int cycles, int pct_new);
    for (int c = 0; c < cycles; c++) begin
      if ($urandom_range(0, 99) < pct_new && free_trk.size() > 2) begin
        line_addr_t line = pick_line(LINE_POOL);
        int pick = $urandom_range(0, 9);
        if (pick < 4) begin
          if (!line_write_active(line)) void'(start_op(K_PUTX, line, 3, $urandom_range(0, 1)));
        end else if (pick < 6) begin
          if (!line_write_active(line)) void'(start_op(K_IO_WR, line, 3, 1'b0));
        end else begin
          void'(start_op(K_READ, line, 3, 1'b0));
        end
      end
      run(1);
    end
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    act = '0;
    dat_in = '0;
    dat_expect = '0;
    alloc_valid = 1'b0;
    dat_in_valid = 1'b0;
    io_wr_valid = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rlast = 1'b0;
    bid = '0;

    reset_all();
    run(20);
    phase_rate();
    phase_hold();

    ar_ready_pct = 70;
    aw_ready_pct = 60;
    w_ready_pct = 60;
    out_ready_pct = 80;
    rd_lat_min = 2;
    rd_lat_max = 60;
    b_lat_min = 2;
    b_lat_max = 60;
    phase_random(6000, 30);
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_lat_max = 10;
    rd_lat_max = 10;
    phase_random(4000, 60);
    aw_ready_pct = 15;
    w_ready_pct  = 15;
    phase_random(3000, 40);
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    drain(20000);
    check_memory();

    $display("writes pushed %0d (%0d write-backs, %0d I/O), reads %0d", n_push, n_putx, n_io,
             n_read);
    $display("pushes behind an outstanding write to the line %0d, reads behind one %0d", n_waw,
             n_raw);
    $display("writes issued while a read of the line was outstanding %0d", n_war);
    $display("cycles with a line in the holding register %0d", n_hold_used);
    if (n_waw < 20 || n_raw < 20 || n_war < 10 || n_io < 50 || n_hold_used < 1)
      fail("coverage of the random run too thin");
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL errors=%0d", errors);
    $finish;
  end

endmodule
