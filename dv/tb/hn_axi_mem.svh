// AXI4 memory slave: sparse memory, programmable read and write-response
// latency, ready back-pressure, interleaved read data across IDs, and hooks
// for poison, error responses and bit flips

typedef struct {
  logic                  awvalid;
  logic [AXI_ID_W-1:0]   awid;
  axi_addr_t             awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic                  wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wuser;
  logic                  bready;
  logic                  arvalid;
  logic [AXI_ID_W-1:0]   arid;
  axi_addr_t             araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  rready;
} axi_req_t;

typedef struct {
  logic                  awready;
  logic                  wready;
  logic                  bvalid;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;
  logic                  arready;
  logic                  rvalid;
  logic [AXI_ID_W-1:0]   rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic                  ruser;
} axi_rsp_t;

class hn_mem_rd;
  int id;
  axi_addr_t addr;
  int beats;
  int sent;
  longint due;
  beat_t data[$];
  bit poison[$];
  logic [1:0] resp;
endclass

class hn_mem_wr;
  int id;
  axi_addr_t addr;
  int beats;
  int got;
  bit strobed;  // a beat with a strobe clear
  longint due;
  logic [1:0] resp;
endclass

class hn_axi_mem;
  hn_checker chk;
  hn_rng rng;
  longint now;

  // Settings
  int rd_lat_min = 120;
  int rd_lat_max = 120;
  int b_lat_min = 20;
  int b_lat_max = 20;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  bit interleave = 1;
  // AWREADY and WREADY held low for stall_len cycles out of every
  // stall_period, 0 for none
  int stall_period = 0;
  int stall_len = 0;
  // R storms. While r_hold is set no R beat starts. With r_beat0_first the
  // first beat of every due read goes out before any second beat. With
  // r_batch above 0, R waits until that many reads are due or the oldest
  // of them has been due for r_batch_wait cycles, then every due read is
  // sent, first beats first, before R waits again.
  bit r_hold;
  bit r_beat0_first;
  int r_batch = 0;
  int r_batch_wait = 200;
  bit r_draining;

  // Contents, per 32-byte beat, with the poison written alongside
  beat_t mem[axi_addr_t];
  bit mem_poison[axi_addr_t];

  // Hooks: beats read with poison or an error response, bits flipped on
  // read (once), write responses with an error
  bit poison_beat[axi_addr_t];
  bit rd_err_beat[axi_addr_t];
  beat_t flip_once[axi_addr_t];
  bit wr_err_line[axi_addr_t];

  // In flight
  hn_mem_rd rds[$];
  hn_mem_wr aws[$];  // waiting for data
  hn_mem_wr bs[$];  // data in, waiting for the response
  logic [AXI_DATA_W-1:0] w_data[$];
  logic [AXI_STRB_W-1:0] w_strb[$];
  logic w_last[$];
  logic w_user[$];
  hn_mem_rd cur_rd;

  axi_rsp_t o;
  axi_req_t prev;
  axi_rsp_t prev_o;

  // Counters
  longint n_ar;
  longint n_aw;
  longint n_r_beats;
  longint n_w_beats;
  int max_rd_inflight;
  int max_wr_inflight;
  // Writes per 64-byte address, all of them and those with a strobe clear
  int n_aw_to[axi_addr_t];
  int n_strobed_to[axi_addr_t];
  // Reads per 64-byte address, all of them and those answered with poison
  // or an error response
  int n_ar_to[axi_addr_t];
  int n_poisoned_ar_to[axi_addr_t];

  function new(hn_checker k, longint unsigned seed);
    chk = k;
    rng = new(seed ^ 64'hA11C_E000);
    reset();
  endfunction

  function void reset();
    rds.delete();
    aws.delete();
    bs.delete();
    w_data.delete();
    w_strb.delete();
    w_last.delete();
    w_user.delete();
    cur_rd = null;
    r_draining = 0;
    o = '{default: '0};
    prev = '{default: '0};
    prev_o = '{default: '0};
  endfunction

  function beat_t read_beat(axi_addr_t a);
    a[4:0] = '0;
    if (mem.exists(a)) return mem[a];
    return init_beat(a);
  endfunction

  function void write_beat(axi_addr_t a, beat_t d, logic [AXI_STRB_W-1:0] s, bit poison);
    beat_t cur;
    a[4:0] = '0;
    cur = read_beat(a);
    for (int i = 0; i < AXI_STRB_W; i++) if (s[i]) cur[i*8+:8] = d[i*8+:8];
    mem[a] = cur;
    if (poison) mem_poison[a] = 1;
  endfunction

  function line_data_t read_line(axi_addr_t a);
    a[5:0] = '0;
    return {read_beat(a + 32), read_beat(a)};
  endfunction

  // Every line the memory holds data for, by line index
  function void lines(ref line_data_t out[lidx_t]);
    foreach (mem[a]) begin
      lidx_t l;
      l = lidx_t'(a >> 6);
      out[l] = read_line(a);
    end
  endfunction

  function bit same_line(axi_addr_t a, axi_addr_t b);
    return a[AXI_ADDR_W-1:6] == b[AXI_ADDR_W-1:6];
  endfunction

  function int rd_inflight_to(axi_addr_t a);
    int n;
    n = 0;
    foreach (rds[i]) if (same_line(rds[i].addr, a)) n++;
    return n;
  endfunction

  function int wr_inflight_to(axi_addr_t a);
    int n;
    n = 0;
    foreach (aws[i]) if (same_line(aws[i].addr, a)) n++;
    foreach (bs[i]) if (same_line(bs[i].addr, a)) n++;
    return n;
  endfunction

  function bit idle();
    return rds.size() == 0 && aws.size() == 0 && bs.size() == 0 && w_data.size() == 0;
  endfunction

  function void check_burst(string ch, axi_addr_t a, logic [7:0] len, logic [2:0] size,
                            logic [1:0] burst);
    if (size != AXI_SIZE_32B || burst != AXI_BURST_INCR || len > 1 || a[4:0] != 0 ||
        (len == 1 && a[5] != 0)) begin
      chk.error($sformatf(
                "memory %s: burst addr %h len %0d size %0d burst %0d is not a line or a beat",
                ch,
                a,
                len,
                size,
                burst
                ));
    end
  endfunction

  function void accept_ar(axi_req_t s);
    hn_mem_rd r;
    check_burst("AR", s.araddr, s.arlen, s.arsize, s.arburst);
    if (wr_inflight_to(s.araddr) != 0) begin
      chk.error($sformatf("memory AR %h while a write to the same line is in flight", s.araddr));
    end
    r = new();
    r.id = int'(s.arid);
    r.addr = s.araddr;
    r.beats = int'(s.arlen) + 1;
    r.due = now + 64'(rng.range(rd_lat_min, rd_lat_max));
    r.resp = AXI_RESP_OKAY;
    for (int k = 0; k < r.beats; k++) begin
      axi_addr_t a;
      beat_t d;
      bit p;
      a = s.araddr + axi_addr_t'(k * 32);
      a[4:0] = '0;
      d = read_beat(a);
      p = mem_poison.exists(a) || poison_beat.exists(a);
      if (flip_once.exists(a)) begin
        d = d ^ flip_once[a];
        flip_once.delete(a);
      end
      if (rd_err_beat.exists(a)) r.resp = AXI_RESP_SLVERR;
      r.data.push_back(d);
      r.poison.push_back(p);
    end
    rds.push_back(r);
    n_ar++;
    n_ar_to[{s.araddr[AXI_ADDR_W-1:6], 6'd0}]++;
    if (r.resp != AXI_RESP_OKAY || r.poison.sum() with (int'(item)) != 0)
      n_poisoned_ar_to[{s.araddr[AXI_ADDR_W-1:6], 6'd0}]++;
    if (rds.size() > max_rd_inflight) max_rd_inflight = rds.size();
  endfunction

  function void accept_aw(axi_req_t s);
    hn_mem_wr w;
    check_burst("AW", s.awaddr, s.awlen, s.awsize, s.awburst);
    if (wr_inflight_to(s.awaddr) != 0 || rd_inflight_to(s.awaddr) != 0) begin
      chk.error($sformatf(
                "memory AW %h while a read or write to the same line is in flight", s.awaddr));
    end
    w = new();
    w.id = int'(s.awid);
    w.addr = s.awaddr;
    w.beats = int'(s.awlen) + 1;
    w.resp = wr_err_line.exists({s.awaddr[AXI_ADDR_W-1:6], 6'd0}) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    aws.push_back(w);
    n_aw++;
    n_aw_to[{s.awaddr[AXI_ADDR_W-1:6], 6'd0}]++;
    if (aws.size() + bs.size() > max_wr_inflight) max_wr_inflight = aws.size() + bs.size();
  endfunction

  // Match write beats to the oldest write address still waiting for data
  function void drain_w();
    while (aws.size() > 0 && w_data.size() > 0) begin
      hn_mem_wr w;
      bit last;
      w = aws[0];
      last = w_last.pop_front();
      if (w_strb[0] != '1) w.strobed = 1;
      write_beat(w.addr + axi_addr_t'(w.got * 32), w_data.pop_front(), w_strb.pop_front(),
                 w_user.pop_front());
      w.got++;
      if (last != (w.got == w.beats)) begin
        chk.error($sformatf(
                  "memory W for %h: WLAST %0d on beat %0d of %0d", w.addr, last, w.got, w.beats));
      end
      if (w.got == w.beats) begin
        if (w.strobed) n_strobed_to[{w.addr[AXI_ADDR_W-1:6], 6'd0}]++;
        void'(aws.pop_front());
        w.due = now + 64'(rng.range(b_lat_min, b_lat_max));
        bs.push_back(w);
      end
    end
  endfunction

  // Held valid must keep its payload until the handshake
  function void check_stable(axi_req_t s);
    if (prev.arvalid && !prev_o.arready) begin
      if (!s.arvalid || s.arid != prev.arid || s.araddr != prev.araddr || s.arlen != prev.arlen)
        chk.error("memory AR changed before its handshake");
    end
    if (prev.awvalid && !prev_o.awready) begin
      if (!s.awvalid || s.awid != prev.awid || s.awaddr != prev.awaddr || s.awlen != prev.awlen)
        chk.error("memory AW changed before its handshake");
    end
    if (prev.wvalid && !prev_o.wready) begin
      if (!s.wvalid || s.wdata != prev.wdata || s.wstrb != prev.wstrb || s.wlast != prev.wlast)
        chk.error("memory W changed before its handshake");
    end
  endfunction

  function hn_mem_rd pick_read();
    hn_mem_rd cand[$];
    bit seen[int];
    if (r_hold) return null;
    if (!interleave && cur_rd != null) return cur_rd;
    foreach (rds[i]) begin
      if (!seen.exists(rds[i].id)) begin
        seen[rds[i].id] = 1;
        if (rds[i].due <= now) cand.push_back(rds[i]);
      end
    end
    if (cand.size() == 0) begin
      r_draining = 0;
      return null;
    end
    if (r_batch > 0 && !r_draining) begin
      longint oldest;
      oldest = now;
      foreach (cand[i]) if (cand[i].due < oldest) oldest = cand[i].due;
      if (cand.size() < r_batch && now - oldest < longint'(r_batch_wait)) return null;
      r_draining = 1;
    end
    if (r_beat0_first || r_batch > 0) begin
      foreach (cand[i]) if (cand[i].sent == 0) return cand[i];
      return cand[0];
    end
    if (!interleave) return cand[0];
    return cand[rng.below(cand.size())];
  endfunction

  // Reads whose data could go out now
  function int reads_due();
    int n;
    n = 0;
    foreach (rds[i]) if (rds[i].due <= now) n++;
    return n;
  endfunction

  function axi_rsp_t step(axi_req_t s, longint t, bit in_reset);
    now = t;
    if (in_reset) begin
      reset();
      return o;
    end
    check_stable(s);

    // handshakes of the cycle that just ended; responses first, so that an
    // address issued in the cycle its hazard cleared counts as ordered
    if (o.rvalid && s.rready) begin
      cur_rd.sent++;
      n_r_beats++;
      if (cur_rd.sent == cur_rd.beats) begin
        foreach (rds[i]) begin
          if (rds[i] == cur_rd) begin
            rds.delete(i);
            break;
          end
        end
        cur_rd = null;
      end
      o.rvalid = 0;
    end
    if (o.bvalid && s.bready) begin
      foreach (bs[i]) begin
        if (bs[i].id == int'(o.bid)) begin
          bs.delete(i);
          break;
        end
      end
      o.bvalid = 0;
    end
    if (s.arvalid && o.arready) accept_ar(s);
    if (s.awvalid && o.awready) accept_aw(s);
    if (s.wvalid && o.wready) begin
      w_data.push_back(s.wdata);
      w_strb.push_back(s.wstrb);
      w_last.push_back(s.wlast);
      w_user.push_back(s.wuser);
      n_w_beats++;
    end
    drain_w();
    prev = s;
    prev_o = o;

    // outputs for the next cycle
    o.arready = rng.pct(ar_ready_pct);
    o.awready = rng.pct(aw_ready_pct);
    o.wready = rng.pct(w_ready_pct);
    if (stall_period > 0 && (now % 64'(stall_period)) < 64'(stall_len)) begin
      o.awready = 1'b0;
      o.wready  = 1'b0;
    end
    if (!o.rvalid) begin
      hn_mem_rd r;
      r = pick_read();
      if (r != null) begin
        cur_rd = r;
        o.rvalid = 1;
        o.rid = AXI_ID_W'(r.id);
        o.rdata = r.data[r.sent];
        o.ruser = r.poison[r.sent];
        o.rresp = r.resp;
        o.rlast = (r.sent == r.beats - 1);
      end
    end
    if (!o.bvalid) begin
      bit seen[int];
      foreach (bs[i]) begin
        if (!seen.exists(bs[i].id)) begin
          seen[bs[i].id] = 1;
          if (bs[i].due <= now) begin
            o.bvalid = 1;
            o.bid = AXI_ID_W'(bs[i].id);
            o.bresp = bs[i].resp;
            break;
          end
        end
      end
    end
    return o;
  endfunction
endclass
