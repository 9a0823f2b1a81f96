// AXI4 I/O master: reads and writes of one line or less, responses matched
// to the oldest transfer of their ID, read data checked against the image

typedef struct {
  logic                  awvalid;
  logic [IO_ID_W-1:0]    awid;
  axi_addr_t             awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic [IO_AWUSER_W-1:0] awuser;
  logic                  wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bready;
  logic                  arvalid;
  logic [IO_ID_W-1:0]    arid;
  axi_addr_t             araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  rready;
} io_req_t;

typedef struct {
  logic                  awready;
  logic                  wready;
  logic                  bvalid;
  logic [IO_ID_W-1:0]    bid;
  logic [1:0]            bresp;
  logic                  arready;
  logic                  rvalid;
  logic [IO_ID_W-1:0]    rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;
} io_rsp_t;

class hn_io_op;
  bit write;
  int id;
  axi_addr_t addr = '0;  // full physical address, 32-byte aligned
  int beats = 2;
  line_data_t wdata = '0;  // in line position
  line_strb_t wstrb = '0;  // in line position
  stash_hint_t hint = '0;  // AWUSER
  bit expect_err;
  bit stash_matched;  // a DATA_STASH was taken for this write

  bit done;
  logic [1:0] resp = '0;
  line_data_t rdata = '0;
  int got;
  int w_sent;
  longint t_start;
  longint t_issue;
  longint t_done;
endclass

class hn_io_master;
  hn_cfg cfg;
  hn_checker chk;
  hn_rng rng;
  longint now;

  int r_ready_pct = 100;
  int b_ready_pct = 100;

  hn_io_op rd_q[$];
  hn_io_op wr_q[$];
  hn_io_op w_q[$];  // address accepted, data to send
  hn_io_op rd_out[int][$];
  hn_io_op wr_out[int][$];
  // Writes with STASH set that the port accepted, oldest first, for the
  // testbench to tell which one a DATA_STASH belongs to
  hn_io_op stash_wr[$];
  int n_open;
  io_req_t o;

  function new(hn_cfg c, hn_checker k, longint unsigned seed);
    cfg = c;
    chk = k;
    rng = new(seed ^ 64'h10_0000);
    reset();
  endfunction

  function void reset();
    foreach (rd_q[i]) rd_q[i].done = 1;
    foreach (wr_q[i]) wr_q[i].done = 1;
    foreach (rd_out[k, i]) rd_out[k][i].done = 1;
    foreach (wr_out[k, i]) wr_out[k][i].done = 1;
    rd_q.delete();
    wr_q.delete();
    w_q.delete();
    rd_out.delete();
    wr_out.delete();
    stash_wr.delete();
    n_open = 0;
    o = '{default: '0};
  endfunction

  function bit idle();
    return n_open == 0;
  endfunction

  function void push(hn_io_op op);
    op.t_start = now;
    n_open++;
    if (op.write) wr_q.push_back(op);
    else rd_q.push_back(op);
  endfunction

  function lidx_t lidx_of(axi_addr_t a);
    return lidx_t'(a >> 9);
  endfunction

  function line_strb_t mask_of(hn_io_op op);
    line_strb_t m;
    m = '0;
    for (int b = 0; b < op.beats; b++) begin
      int pos;
      pos = int'(op.addr[5]) + b;
      m[pos*STRB_W+:STRB_W] = '1;
    end
    return m;
  endfunction

  function void finish_read(hn_io_op op);
    lidx_t l;
    op.done   = 1;
    op.t_done = now;
    n_open--;
    l = lidx_of(op.addr);
    if (op.expect_err) begin
      if (op.resp != AXI_RESP_SLVERR)
        chk.error($sformatf("I/O read %h: response %0d, want SLVERR", op.addr, op.resp));
      return;
    end
    if (op.resp != AXI_RESP_OKAY) begin
      if (!chk.poison_ok(l))
        chk.error($sformatf("I/O read %h: response %0d", op.addr, op.resp));
      return;
    end
    if (!chk.seen_between(l, op.t_issue, now, op.rdata, mask_of(op))) begin
      chk.error($sformatf(
                "I/O read %h id %0d: data matches no value the line held\n  got  %h\n  want %h",
                op.addr,
                op.id,
                op.rdata,
                chk.get(
                    l
                )
                ));
    end
  endfunction

  function void finish_write(hn_io_op op);
    op.done   = 1;
    op.t_done = now;
    n_open--;
    if (op.expect_err) begin
      if (op.resp != AXI_RESP_SLVERR)
        chk.error($sformatf("I/O write %h: response %0d, want SLVERR", op.addr, op.resp));
      return;
    end
    if (op.resp != AXI_RESP_OKAY)
      chk.error($sformatf("I/O write %h: response %0d", op.addr, op.resp));
    chk.io_write_done(lidx_of(op.addr));
  endfunction

  function io_req_t step(io_rsp_t s, longint t, bit in_reset);
    now = t;
    if (in_reset) begin
      reset();
      return o;
    end

    // handshakes of the cycle that just ended
    if (o.arvalid && s.arready) begin
      hn_io_op op;
      op = rd_q.pop_front();
      op.t_issue = now;
      rd_out[op.id].push_back(op);
      o.arvalid = 0;
    end
    if (o.awvalid && s.awready) begin
      hn_io_op op;
      op = wr_q.pop_front();
      op.t_issue = now;
      wr_out[op.id].push_back(op);
      w_q.push_back(op);
      if (!op.expect_err) chk.io_write_start(lidx_of(op.addr), op.wdata, op.wstrb);
      if (op.hint.stash && !op.expect_err) stash_wr.push_back(op);
      o.awvalid = 0;
    end
    if (o.wvalid && s.wready) begin
      chk.note($sformatf(
               "I/O W id %0d addr %h beat %0d strobes %h",
               w_q[0].id,
               w_q[0].addr,
               int'(w_q[0].addr[5]) + w_q[0].w_sent,
               o.wstrb
               ));
      w_q[0].w_sent++;
      if (w_q[0].w_sent == w_q[0].beats) void'(w_q.pop_front());
      o.wvalid = 0;
    end
    if (s.rvalid && o.rready) begin
      int id;
      id = int'(s.rid);
      if (!rd_out.exists(id) || rd_out[id].size() == 0) begin
        chk.error($sformatf("I/O R beat with ID %0d and no read of that ID outstanding", id));
      end else begin
        hn_io_op op;
        int pos;
        op  = rd_out[id][0];
        pos = int'(op.addr[5]) + op.got;
        if (pos < BEATS) op.rdata[pos*BEAT_W+:BEAT_W] = s.rdata;
        if (op.got == 0 || s.rresp != AXI_RESP_OKAY) op.resp = s.rresp;
        op.got++;
        if (s.rlast != (op.got == op.beats)) begin
          chk.error($sformatf(
                    "I/O read %h: RLAST %0d on beat %0d of %0d", op.addr, s.rlast, op.got, op.beats
                    ));
        end
        if (op.got == op.beats) begin
          void'(rd_out[id].pop_front());
          finish_read(op);
        end
      end
    end
    if (s.bvalid && o.bready) begin
      int id;
      id = int'(s.bid);
      if (!wr_out.exists(id) || wr_out[id].size() == 0) begin
        chk.error($sformatf("I/O B with ID %0d and no write of that ID outstanding", id));
      end else begin
        hn_io_op op;
        op = wr_out[id].pop_front();
        if (op.w_sent != op.beats)
          chk.error($sformatf("I/O B for %h before its data was sent", op.addr));
        op.resp = s.bresp;
        finish_write(op);
      end
    end

    // outputs for the next cycle
    if (!o.arvalid && rd_q.size() > 0) begin
      hn_io_op op;
      op = rd_q[0];
      o.arvalid = 1;
      o.arid = IO_ID_W'(op.id);
      o.araddr = op.addr;
      o.arlen = 8'(op.beats - 1);
      o.arsize = AXI_SIZE_32B;
      o.arburst = AXI_BURST_INCR;
    end
    if (!o.awvalid && wr_q.size() > 0) begin
      hn_io_op op;
      op = wr_q[0];
      o.awvalid = 1;
      o.awid = IO_ID_W'(op.id);
      o.awaddr = op.addr;
      o.awlen = 8'(op.beats - 1);
      o.awsize = AXI_SIZE_32B;
      o.awburst = AXI_BURST_INCR;
      o.awuser = op.hint;
    end
    if (!o.wvalid && w_q.size() > 0) begin
      hn_io_op op;
      int pos;
      op = w_q[0];
      pos = int'(op.addr[5]) + op.w_sent;
      o.wvalid = 1;
      o.wdata = op.wdata[pos*BEAT_W+:BEAT_W];
      o.wstrb = op.wstrb[pos*STRB_W+:STRB_W];
      o.wlast = (op.w_sent == op.beats - 1);
    end
    o.rready = rng.pct(r_ready_pct);
    o.bready = rng.pct(b_ready_pct);
    return o;
  endfunction
endclass
