// Top-level testbench of the home node. Behavioral agents, the memory and
// the I/O master run inside hn_env, stepped once a clock edge; every
// transfer at the home's ports also goes to the C reference model.
module tb_top
  import pvh_pkg::*;
  import hn_tb_pkg::*;
#(
`ifdef PVH_REDUCED
    parameter int unsigned AGENTS = PNR_AGENTS,
    parameter int unsigned TRACKERS = PNR_TRACKERS,
    parameter int unsigned SETS = PNR_SETS,
    parameter int unsigned AXI_READS = PNR_AXI_READS,
    parameter int unsigned AXI_WRITES = PNR_AXI_WRITES
`elsif PVH_AGENTS64
    parameter int unsigned AGENTS = COARSE_BUILD_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SETS = FULL_SETS,
    parameter int unsigned AXI_READS = FULL_AXI_READS,
    parameter int unsigned AXI_WRITES = FULL_AXI_WRITES
`else
    parameter int unsigned AGENTS = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SETS = FULL_SETS,
    parameter int unsigned AXI_READS = FULL_AXI_READS,
    parameter int unsigned AXI_WRITES = FULL_AXI_WRITES
`endif
);

  // ---------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  // The units take the reset from a register behind the reset pin, which
  // holds its power-up value until the first edge. Their assertions start
  // once that register has passed the reset on, so that a random start
  // state is not checked in the one cycle before the units see the reset.
  initial begin
    $assertoff(0, tb_top.u_dut);
    @(posedge clk);
    @(negedge clk);
    $asserton(0, tb_top.u_dut);
  end

  // ---------------------------------------------------------------------
  // Home ports
  // ---------------------------------------------------------------------
  logic req_valid;
  logic req_ready;
  req_msg_t req;
  logic [AGENTS-1:0] req_crd;
  logic fwd_valid;
  logic fwd_ready;
  fwd_msg_t fwd;
  logic [AGENTS-1:0] fwd_crd;
  logic rsp_out_valid;
  logic rsp_out_ready;
  rsp_msg_t rsp_out;
  logic [AGENTS-1:0] rsp_out_crd;
  logic rsp_in_valid;
  logic rsp_in_ready;
  rsp_msg_t rsp_in;
  logic [AGENTS-1:0] rsp_in_crd;
  logic dat_out_valid;
  logic dat_out_ready;
  dat_msg_t dat_out;
  logic [AGENTS-1:0] dat_out_crd;
  logic dat_in_valid;
  logic dat_in_ready;
  dat_msg_t dat_in;
  logic [AGENTS-1:0] dat_in_crd;

  axi_req_t m_req;
  axi_rsp_t m_rsp;
  io_req_t s_req;
  io_rsp_t s_rsp;

  hn_tb_if u_if (.clk(clk));
  logic irq;

  assign u_if.rst_n = rst_n;
  assign u_if.req_ready = req_ready;
  assign u_if.req_crd = agent_vec_t'(req_crd);
  assign u_if.fwd_valid = fwd_valid;
  assign u_if.rsp_out_valid = rsp_out_valid;
  assign u_if.rsp_in_ready = rsp_in_ready;
  assign u_if.rsp_in_crd = agent_vec_t'(rsp_in_crd);
  assign u_if.dat_out_valid = dat_out_valid;
  assign u_if.dat_in_ready = dat_in_ready;
  assign u_if.dat_in_crd = agent_vec_t'(dat_in_crd);
  assign u_if.m_awvalid = m_req.awvalid;
  assign u_if.m_wvalid = m_req.wvalid;
  assign u_if.m_bready = m_req.bready;
  assign u_if.m_arvalid = m_req.arvalid;
  assign u_if.m_rready = m_req.rready;
  assign u_if.s_awready = s_rsp.awready;
  assign u_if.s_wready = s_rsp.wready;
  assign u_if.s_bvalid = s_rsp.bvalid;
  assign u_if.s_arready = s_rsp.arready;
  assign u_if.s_rvalid = s_rsp.rvalid;

  // SRAM error injection and the interrupt pin
  hn_sram_if u_sram (.clk(clk));
  assign u_sram.irq = irq;

  // The gate-level netlist is the reduced build and has no parameters
  pvh_top
`ifndef PVH_GLS
  #(
      .AGENTS(AGENTS),
      .TRACKERS(TRACKERS),
      .SETS(SETS),
      .AXI_READS(AXI_READS),
      .AXI_WRITES(AXI_WRITES)
  )
`endif
  u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req_valid(req_valid),
      .o_req_ready(req_ready),
      .i_req(req),
      .o_req_crd(req_crd),
      .o_fwd_valid(fwd_valid),
      .i_fwd_ready(fwd_ready),
      .o_fwd(fwd),
      .i_fwd_crd(fwd_crd),
      .o_rsp_out_valid(rsp_out_valid),
      .i_rsp_out_ready(rsp_out_ready),
      .o_rsp_out(rsp_out),
      .i_rsp_out_crd(rsp_out_crd),
      .i_rsp_in_valid(rsp_in_valid),
      .o_rsp_in_ready(rsp_in_ready),
      .i_rsp_in(rsp_in),
      .o_rsp_in_crd(rsp_in_crd),
      .o_dat_out_valid(dat_out_valid),
      .i_dat_out_ready(dat_out_ready),
      .o_dat_out(dat_out),
      .i_dat_out_crd(dat_out_crd),
      .i_dat_in_valid(dat_in_valid),
      .o_dat_in_ready(dat_in_ready),
      .i_dat_in(dat_in),
      .o_dat_in_crd(dat_in_crd),
      .o_m_awvalid(m_req.awvalid),
      .i_m_awready(m_rsp.awready),
      .o_m_awid(m_req.awid),
      .o_m_awaddr(m_req.awaddr),
      .o_m_awlen(m_req.awlen),
      .o_m_awsize(m_req.awsize),
      .o_m_awburst(m_req.awburst),
      .o_m_wvalid(m_req.wvalid),
      .i_m_wready(m_rsp.wready),
      .o_m_wdata(m_req.wdata),
      .o_m_wstrb(m_req.wstrb),
      .o_m_wlast(m_req.wlast),
      .o_m_wuser(m_req.wuser),
      .i_m_bvalid(m_rsp.bvalid),
      .o_m_bready(m_req.bready),
      .i_m_bid(m_rsp.bid),
      .i_m_bresp(m_rsp.bresp),
      .o_m_arvalid(m_req.arvalid),
      .i_m_arready(m_rsp.arready),
      .o_m_arid(m_req.arid),
      .o_m_araddr(m_req.araddr),
      .o_m_arlen(m_req.arlen),
      .o_m_arsize(m_req.arsize),
      .o_m_arburst(m_req.arburst),
      .i_m_rvalid(m_rsp.rvalid),
      .o_m_rready(m_req.rready),
      .i_m_rid(m_rsp.rid),
      .i_m_rdata(m_rsp.rdata),
      .i_m_rresp(m_rsp.rresp),
      .i_m_rlast(m_rsp.rlast),
      .i_m_ruser(m_rsp.ruser),
      .i_s_awvalid(s_req.awvalid),
      .o_s_awready(s_rsp.awready),
      .i_s_awid(s_req.awid),
      .i_s_awaddr(s_req.awaddr),
      .i_s_awlen(s_req.awlen),
      .i_s_awsize(s_req.awsize),
      .i_s_awburst(s_req.awburst),
      .i_s_awuser(s_req.awuser),
      .i_s_wvalid(s_req.wvalid),
      .o_s_wready(s_rsp.wready),
      .i_s_wdata(s_req.wdata),
      .i_s_wstrb(s_req.wstrb),
      .i_s_wlast(s_req.wlast),
      .o_s_bvalid(s_rsp.bvalid),
      .i_s_bready(s_req.bready),
      .o_s_bid(s_rsp.bid),
      .o_s_bresp(s_rsp.bresp),
      .i_s_arvalid(s_req.arvalid),
      .o_s_arready(s_rsp.arready),
      .i_s_arid(s_req.arid),
      .i_s_araddr(s_req.araddr),
      .i_s_arlen(s_req.arlen),
      .i_s_arsize(s_req.arsize),
      .i_s_arburst(s_req.arburst),
      .o_s_rvalid(s_rsp.rvalid),
      .i_s_rready(s_req.rready),
      .o_s_rid(s_rsp.rid),
      .o_s_rdata(s_rsp.rdata),
      .o_s_rresp(s_rsp.rresp),
      .o_s_rlast(s_rsp.rlast),
      .i_psel(u_if.psel),
      .i_penable(u_if.penable),
      .i_pwrite(u_if.pwrite),
      .i_paddr(u_if.paddr),
      .i_pwdata(u_if.pwdata),
      .o_prdata(u_if.prdata),
      .o_pready(u_if.pready),
      .o_pslverr(u_if.pslverr),
      .o_irq(irq)
  );

  // Cover points, on the RTL only
`ifndef PVH_GLS
  bind pvh_top hn_cover #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS)
  ) u_cover (.*);
  bind pvh_req_in hn_cover_req_in #(.AGENTS(AGENTS)) u_cover (.*);
  bind pvh_req_in_wait hn_cover_req_in_wait u_cover (.*);
  bind pvh_tt hn_cover_tt #(.TRACKERS(TRACKERS)) u_cover (.*);
  bind pvh_dcache_decide hn_cover_dcache u_cover (.*);
  bind pvh_dcache_front hn_cover_dcache_front u_cover (.*);
  bind pvh_dmem_wr hn_cover_dmem_wr #(.VICTIMS(VICTIMS)) u_cover (.*);
  bind pvh_dmem_fill hn_cover_dmem_fill u_cover (.*);
`endif

  // ---------------------------------------------------------------------
  // Environment, stepped at every edge
  // ---------------------------------------------------------------------
  hn_cfg cfg;
  hn_env env;
  hn_test_base tests;
  string test_name;
  longint unsigned seed;
  int keep_pct;
  bit model_on = 0;
  bit prev_rst_n = 1'b1;

  function automatic agent_vec_t widen(logic [AGENTS-1:0] v);
    return agent_vec_t'(v);
  endfunction

  function automatic hn_sample_t sample_ports();
    hn_sample_t s;
    s.rst_n = rst_n;
    s.req_ready = req_ready;
    s.req_crd = widen(req_crd);
    s.fwd_valid = fwd_valid;
    s.fwd = fwd;
    s.rsp_out_valid = rsp_out_valid;
    s.rsp_out = rsp_out;
    s.rsp_in_ready = rsp_in_ready;
    s.rsp_in_crd = widen(rsp_in_crd);
    s.dat_out_valid = dat_out_valid;
    s.dat_out = dat_out;
    s.dat_in_ready = dat_in_ready;
    s.dat_in_crd = widen(dat_in_crd);
    s.mem = m_req;
    s.io = s_rsp;
    return s;
  endfunction

  // Every transfer of the cycle that just ended, to the model, in the
  // order its interface asks for
  function automatic void to_model(hn_sample_t s);
    if (s.fwd_valid && fwd_ready) begin
      hn_model_fwd(cycle, int'(s.fwd.op), 64'(s.fwd.targets), int'(s.fwd.to_home),
                   int'(s.fwd.requester), int'(s.fwd.txn), int'(s.fwd.trk), longint'(s.fwd.addr));
    end
    if (s.rsp_out_valid && rsp_out_ready) begin
      hn_model_rsp_out(cycle, int'(s.rsp_out.op), int'(s.rsp_out.src), int'(s.rsp_out.dst),
                       int'(s.rsp_out.txn), int'(s.rsp_out.trk), int'(s.rsp_out.qos),
                       int'(s.rsp_out.amo), int'(s.rsp_out.acks));
    end
    if (s.dat_out_valid && dat_out_ready && s.dat_out.op == DAT_DATA_STASH) begin
      hn_model_dat_stash(cycle, int'(s.dat_out.src), int'(s.dat_out.dst), int'(s.dat_out.txn),
                         int'(s.dat_out.trk), int'(s.dat_out.acks), int'(s.dat_out.dirty),
                         int'(s.dat_out.beat), int'(s.dat_out.poison), longint'(s.dat_out.addr));
    end else if (s.dat_out_valid && dat_out_ready) begin
      hn_model_dat_out(cycle, int'(s.dat_out.op), int'(s.dat_out.src), int'(s.dat_out.dst),
                       int'(s.dat_out.txn), int'(s.dat_out.trk), int'(s.dat_out.acks),
                       int'(s.dat_out.dirty), int'(s.dat_out.beat), int'(s.dat_out.poison));
    end
    if (m_req.arvalid && m_rsp.arready) begin
      hn_model_m_ar(cycle, int'(m_req.arid), longint'(m_req.araddr), int'(m_req.arlen),
                    int'(m_req.arsize), int'(m_req.arburst));
    end
    if (m_req.awvalid && m_rsp.awready) begin
      hn_model_m_aw(cycle, int'(m_req.awid), longint'(m_req.awaddr), int'(m_req.awlen),
                    int'(m_req.awsize), int'(m_req.awburst));
    end
    if (m_req.wvalid && m_rsp.wready) begin
      hn_model_m_w(cycle, longint'(m_req.wstrb), int'(m_req.wlast), int'(m_req.wuser));
    end
    if (s_rsp.bvalid && s_req.bready) begin
      hn_model_s_b(cycle, int'(s_rsp.bid), int'(s_rsp.bresp));
    end
    if (s_rsp.rvalid && s_req.rready) begin
      hn_model_s_r(cycle, int'(s_rsp.rid), int'(s_rsp.rresp), int'(s_rsp.rlast));
    end

    if (req_valid && s.req_ready) begin
      hn_model_req(cycle, int'(req.op), int'(req.src), int'(req.txn), longint'(req.addr),
                   int'(req.qos), int'(req.granted), int'(req.amo), int'(req.dword));
    end
    if (rsp_in_valid && s.rsp_in_ready) begin
      hn_model_rsp_in(cycle, int'(rsp_in.op), int'(rsp_in.src), int'(rsp_in.dst), int'(rsp_in.txn),
                      int'(rsp_in.trk));
    end
    if (dat_in_valid && s.dat_in_ready) begin
      hn_model_dat_in(cycle, int'(dat_in.op), int'(dat_in.src), int'(dat_in.dst), int'(dat_in.txn),
                      int'(dat_in.trk), int'(dat_in.beat), int'(dat_in.poison));
    end
    if (m_rsp.rvalid && m_req.rready) begin
      hn_model_m_r(cycle, int'(m_rsp.rid), int'(m_rsp.rresp), int'(m_rsp.rlast), int'(m_rsp.ruser));
    end
    if (m_rsp.bvalid && m_req.bready) begin
      hn_model_m_b(cycle, int'(m_rsp.bid), int'(m_rsp.bresp));
    end
    if (s_req.awvalid && s_rsp.awready) begin
      hn_model_s_aw(cycle, int'(s_req.awid), longint'(s_req.awaddr), int'(s_req.awlen),
                    int'(s_req.awsize), int'(s_req.awburst), int'(s_req.awuser));
    end
    if (s_req.wvalid && s_rsp.wready) begin
      hn_model_s_w(cycle, longint'(s_req.wstrb), int'(s_req.wlast));
    end
    if (s_req.arvalid && s_rsp.arready) begin
      hn_model_s_ar(cycle, int'(s_req.arid), longint'(s_req.araddr), int'(s_req.arlen),
                    int'(s_req.arsize), int'(s_req.arburst));
    end

    if (s.req_crd != 0) hn_model_credit(cycle, HN_CH_REQ, 64'(s.req_crd));
    if (s.rsp_in_crd != 0) hn_model_credit(cycle, HN_CH_RSP_IN, 64'(s.rsp_in_crd));
    if (s.dat_in_crd != 0) hn_model_credit(cycle, HN_CH_DAT_IN, 64'(s.dat_in_crd));
    if (fwd_crd != 0) hn_model_credit(cycle, HN_CH_FWD, 64'(widen(fwd_crd)));
    if (rsp_out_crd != 0) hn_model_credit(cycle, HN_CH_RSP_OUT, 64'(widen(rsp_out_crd)));
    if (dat_out_crd != 0) hn_model_credit(cycle, HN_CH_DAT_OUT, 64'(widen(dat_out_crd)));
  endfunction

  // The drive comes back as a value, so that the assignments below always
  // follow the step even where a simulator reorders calls to class methods
  always @(posedge clk) begin
    hn_sample_t s;
    hn_drive_t  dv;
    cycle <= cycle + 1;
    s = sample_ports();
    if (model_on) begin
      if (!s.rst_n && prev_rst_n) hn_model_reset(cycle);
      if (s.rst_n) to_model(s);
    end
    prev_rst_n <= s.rst_n;
    env.count_d1_hold(u_sram.d1_hold, u_sram.d1_hold_write);
    env.count_rates(u_sram.pass_fire, u_sram.putx_live, u_sram.putx_alloc, u_sram.lw_ready,
                    u_sram.lw_push, u_sram.lw_blocked, u_sram.w_beat);
    env.count_sink(u_sram.merge_port_wait, u_sram.slot_read, u_sram.dbuf_write_pending);
    dv = env.step(s, cycle);
    if (tests != null && !tests.test_over && cycle > tests.test_cycle_limit) tests.time_out();
    rst_n <= dv.rst_n;
    req_valid <= dv.req_valid;
    req <= dv.req;
    fwd_ready <= dv.fwd_ready;
    fwd_crd <= dv.fwd_crd[AGENTS-1:0];
    rsp_out_ready <= dv.rsp_out_ready;
    rsp_out_crd <= dv.rsp_out_crd[AGENTS-1:0];
    rsp_in_valid <= dv.rsp_in_valid;
    rsp_in <= dv.rsp_in;
    dat_out_ready <= dv.dat_out_ready;
    dat_out_crd <= dv.dat_out_crd[AGENTS-1:0];
    dat_in_valid <= dv.dat_in_valid;
    dat_in <= dv.dat_in;
    m_rsp <= dv.mem;
    s_req <= dv.io;
  end

  initial begin
    u_if.psel = 1'b0;
    u_if.penable = 1'b0;
    u_if.pwrite = 1'b0;
    u_if.paddr = '0;
    u_if.pwdata = '0;
    req_valid = 1'b0;
    req = '0;
    rsp_in_valid = 1'b0;
    rsp_in = '0;
    dat_in_valid = 1'b0;
    dat_in = '0;
    fwd_ready = 1'b0;
    rsp_out_ready = 1'b0;
    dat_out_ready = 1'b0;
    fwd_crd = '0;
    rsp_out_crd = '0;
    dat_out_crd = '0;
    m_rsp = '{default: '0};
    s_req = '{default: '0};

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    cfg = new();
    cfg.agents = AGENTS;
    cfg.trackers = TRACKERS;
    cfg.sets = SETS;
    cfg.place_carveout(1024);
    if ($test$plusargs("TRACE")) cfg.trace = 1;
    if ($value$plusargs("STASH_KEEP_PCT=%d", keep_pct)) cfg.stash_keep_pct = keep_pct;
    env = new(cfg, seed);
    hn_model_init(AGENTS, TRACKERS);
    if ($test$plusargs("MODEL_TRACE")) hn_model_set_option(HN_OPT_TRACE, 1);
    model_on = 1;
    $display("TEST %s starts, seed %0d, %0d agents, %0d trackers, %0d sets", test_name, seed,
             AGENTS, TRACKERS, SETS);
    hn_sram_inject::vif = u_sram;
    tests = hn_make_test(test_name, cfg, env, u_if, seed);
    tests.run_test(test_name);
  end

endmodule
