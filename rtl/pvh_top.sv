// Pavlodar-HN home node, one address slice.
module pvh_top
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SETS = FULL_SETS,
    parameter int unsigned AXI_READS = FULL_AXI_READS,
    parameter int unsigned AXI_WRITES = FULL_AXI_WRITES
) (
    input logic i_clk,
    input logic i_rst_n,

    // REQ in
    input  logic                  i_req_valid,
    output logic                  o_req_ready,
    input  req_msg_t              i_req,
    output logic     [AGENTS-1:0] o_req_crd,

    // FWD out
    output logic                  o_fwd_valid,
    input  logic                  i_fwd_ready,
    output fwd_msg_t              o_fwd,
    input  logic     [AGENTS-1:0] i_fwd_crd,

    // RSP out
    output logic                  o_rsp_out_valid,
    input  logic                  i_rsp_out_ready,
    output rsp_msg_t              o_rsp_out,
    input  logic     [AGENTS-1:0] i_rsp_out_crd,

    // RSP in
    input  logic                  i_rsp_in_valid,
    output logic                  o_rsp_in_ready,
    input  rsp_msg_t              i_rsp_in,
    output logic     [AGENTS-1:0] o_rsp_in_crd,

    // DATA out
    output logic                  o_dat_out_valid,
    input  logic                  i_dat_out_ready,
    output dat_msg_t              o_dat_out,
    input  logic     [AGENTS-1:0] i_dat_out_crd,

    // DATA in
    input  logic                  i_dat_in_valid,
    output logic                  o_dat_in_ready,
    input  dat_msg_t              i_dat_in,
    output logic     [AGENTS-1:0] o_dat_in_crd,

    // AXI4 master to memory
    output logic                       o_m_awvalid,
    input  logic                       i_m_awready,
    output logic      [  AXI_ID_W-1:0] o_m_awid,
    output axi_addr_t                  o_m_awaddr,
    output logic      [           7:0] o_m_awlen,
    output logic      [           2:0] o_m_awsize,
    output logic      [           1:0] o_m_awburst,
    output logic                       o_m_wvalid,
    input  logic                       i_m_wready,
    output logic      [AXI_DATA_W-1:0] o_m_wdata,
    output logic      [AXI_STRB_W-1:0] o_m_wstrb,
    output logic                       o_m_wlast,
    output logic                       o_m_wuser,
    input  logic                       i_m_bvalid,
    output logic                       o_m_bready,
    input  logic      [  AXI_ID_W-1:0] i_m_bid,
    input  logic      [           1:0] i_m_bresp,
    output logic                       o_m_arvalid,
    input  logic                       i_m_arready,
    output logic      [  AXI_ID_W-1:0] o_m_arid,
    output axi_addr_t                  o_m_araddr,
    output logic      [           7:0] o_m_arlen,
    output logic      [           2:0] o_m_arsize,
    output logic      [           1:0] o_m_arburst,
    input  logic                       i_m_rvalid,
    output logic                       o_m_rready,
    input  logic      [  AXI_ID_W-1:0] i_m_rid,
    input  logic      [AXI_DATA_W-1:0] i_m_rdata,
    input  logic      [           1:0] i_m_rresp,
    input  logic                       i_m_rlast,
    input  logic                       i_m_ruser,

    // AXI4 slave for I/O masters
    input  logic                        i_s_awvalid,
    output logic                        o_s_awready,
    input  logic      [    IO_ID_W-1:0] i_s_awid,
    input  axi_addr_t                   i_s_awaddr,
    input  logic      [            7:0] i_s_awlen,
    input  logic      [            2:0] i_s_awsize,
    input  logic      [            1:0] i_s_awburst,
    input  logic      [IO_AWUSER_W-1:0] i_s_awuser,
    input  logic                        i_s_wvalid,
    output logic                        o_s_wready,
    input  logic      [ AXI_DATA_W-1:0] i_s_wdata,
    input  logic      [ AXI_STRB_W-1:0] i_s_wstrb,
    input  logic                        i_s_wlast,
    output logic                        o_s_bvalid,
    input  logic                        i_s_bready,
    output logic      [    IO_ID_W-1:0] o_s_bid,
    output logic      [            1:0] o_s_bresp,
    input  logic                        i_s_arvalid,
    output logic                        o_s_arready,
    input  logic      [    IO_ID_W-1:0] i_s_arid,
    input  axi_addr_t                   i_s_araddr,
    input  logic      [            7:0] i_s_arlen,
    input  logic      [            2:0] i_s_arsize,
    input  logic      [            1:0] i_s_arburst,
    output logic                        o_s_rvalid,
    input  logic                        i_s_rready,
    output logic      [    IO_ID_W-1:0] o_s_rid,
    output logic      [ AXI_DATA_W-1:0] o_s_rdata,
    output logic      [            1:0] o_s_rresp,
    output logic                        o_s_rlast,

    // APB registers
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    output logic [          31:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    output logic o_irq
);

  // A build has a precise sharer vector up to 16 agents, or 64 agents in
  // groups of four
  if ((AGENTS == 0) || ((AGENTS > PRECISE_AGENTS_MAX) && (AGENTS != AGENTS_MAX))) begin : g_bad_agents
    $error("pvh_top: AGENTS must be 1 to %0d, or %0d", PRECISE_AGENTS_MAX, AGENTS_MAX);
  end

  cfg_t cfg;
  err_evt_t [ERR_SRCS-1:0] err;
  err_cnt_t [ERR_SRCS-1:0] err_cnt;

  // Handshake and credit outputs of the units, before the reset gate
  logic req_ready;
  logic [AGENTS-1:0] req_crd;
  logic fwd_valid;
  logic rsp_out_valid;
  logic rsp_in_ready;
  logic [AGENTS-1:0] rsp_in_crd;
  logic dat_out_valid;
  logic dat_in_ready;
  logic [AGENTS-1:0] dat_in_crd;
  logic m_awvalid;
  logic m_wvalid;
  logic m_bready;
  logic m_arvalid;
  logic m_rready;
  logic s_awready;
  logic s_wready;
  logic s_bvalid;
  logic s_arready;
  logic s_rvalid;
  logic pready;

  // Inbound credit checks
  logic rsp_in_ok;
  logic dat_in_ok;
  logic rsp_in_fire;
  logic dat_in_fire;

  // Memory R and DATA in held off while a data-buffer queue may fill
  logic lr_hold;
  logic dat_in_hold;

  // Internal sources
  logic io_req_valid;
  logic io_req_ready;
  int_req_t io_req;
  trk_t io_req_trk;
  logic ras_req_valid;
  logic ras_req_ready;
  int_req_t ras_req;
  trk_t ras_req_trk;

  // Allocation and completion
  logic pick;
  logic alloc_valid;
  trk_req_t alloc;
  trk_t alloc_tracker;
  trk_t alloc_trk;
  logic alloc_avail;
  logic free_valid;
  trk_t free_trk;
  pool_e free_pool;
  logic free_amo;

  // RETRY and CRD_GRANT
  logic rin_valid;
  logic rin_ready;
  rsp_msg_t rin;

  // Passes and decisions
  logic pass_valid;
  logic pass_ready;
  pass_t pass;
  logic pass_kill;
  logic pass_bad;
  logic proto_valid;
  pass_t proto_pass;
  logic proto_hit;
  dir_entry_t proto_entry_in;
  logic proto_ue;
  dir_entry_t proto_entry_out;
  logic proto_we;
  act_t proto_act;
  act_t act;

  // Wake-ups
  logic install_valid;
  set_t install_set;
  way_t install_way;
  logic way_free_valid;
  set_t way_free_set;
  logic vcrd_free;

  // Per-tracker events
  logic [TRACKERS-1:0] evt_full;
  logic [TRACKERS-1:0] evt_wr;
  logic [TRACKERS-1:0] evt_fwd;
  logic [TRACKERS-1:0] evt_rsp;
  logic [TRACKERS-1:0] evt_operand;
  logic [TRACKERS-1:0] evt_alu;
  logic [TRACKERS-1:0] evt_io;
  logic [TRACKERS-1:0] evt_dat_in;
  logic [TRACKERS-1:0] evt_dat_beat;
  logic [TRACKERS-1:0] dat_expect;
  logic [TRACKERS-1:0] opnd_expect;
  logic beat_drop;

  // Stashing: cancels from pvh_data, accepted replies from pvh_tt
  logic [TRACKERS-1:0] stash_cancel;
  logic stash_kept;
  logic stash_dropped;

  // Atomics and I/O completion
  logic amo_go_valid;
  amo_go_t amo_go;
  logic io_done_valid;
  trk_t io_done_trk;
  logic io_done_err;
  logic clear_valid;
  logic keep_valid;
  trk_t clear_trk;

  // Directory memory side
  logic fill_req_valid;
  fill_req_t fill_req;
  logic vcrd_avail;
  logic vcrd_take;
  blk_t vcrd_blk;
  logic probe_valid;
  blk_t probe_blk;
  logic probe_hit;
  logic victim_valid;
  logic victim_ready;
  victim_t victim;
  logic fill_valid;
  logic fill_ready;
  fill_t fill;
  logic post_valid;
  post_t post;
  logic sweep_start;
  logic sweep_busy;
  logic sweep_done;

  // Scrubber
  logic scrub_valid;
  logic scrub_ready;
  set_t scrub_set;
  way_t scrub_way;
  logic scrub_word;
  logic scrub_ue_valid;
  line_addr_t scrub_ue_line;

  // Memory master clients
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

  // Slot access
  logic io_wr_valid;
  trk_t io_wr_trk;
  logic io_wr_beat;
  beat_t io_wr_data;
  strb_t io_wr_strb;
  logic io_wr_last;
  logic io_rd_valid;
  logic io_rd_ready;
  trk_t io_rd_trk;
  logic io_rd_beat;
  logic io_rd_data_valid;
  beat_t io_rd_data;
  logic io_rd_poison;
  logic amo_rd_valid;
  logic amo_rd_ready;
  trk_t amo_rd_trk;
  logic amo_rd_beat;
  logic amo_rd_data_valid;
  beat_t amo_rd_data;
  logic amo_rd_poison;
  logic amo_wr_valid;
  trk_t amo_wr_trk;
  dword_idx_t amo_wr_dword;
  logic amo_wr_en;
  logic [63:0] amo_wr_data;
  logic amo_res_valid;
  logic amo_res_ready;
  dat_msg_t amo_res;

  // DATA in split: operands to the atomic unit, the rest to the slots
  logic dat_in_is_operand;

  // Core reset, not reset itself because it is the reset. The units but
  // pvh_ras take it, so their reset tree starts at a register instead of
  // the pin's late input delay, and the pin drives only this register,
  // pvh_ras and the output gate.
  logic core_rst_n_r;

  always_ff @(posedge i_clk) begin
    core_rst_n_r <= i_rst_n;
  end

  assign rsp_in_fire = i_rsp_in_valid && o_rsp_in_ready && rsp_in_ok;
  assign dat_in_fire = i_dat_in_valid && o_dat_in_ready && dat_in_ok;
  assign dat_in_is_operand = (i_dat_in.op == DAT_OPERAND);

  // A reply that carries data keeps its tracker until both beats are in,
  // in either order, so no beat can reach the slot after the tracker is
  // reused. The slot may already be full (an I/O full-line write), so its
  // full event can't tell. evt_dat_in marks beat 1 and evt_dat_beat any
  // beat. A beat that pvh_data refuses raises no event either.
  always_comb begin
    evt_dat_in   = '0;
    evt_dat_beat = '0;
    if (dat_in_fire && (i_dat_in.op == DAT_WB_DATA) && (32'(i_dat_in.trk) < TRACKERS)) begin
      evt_dat_in[i_dat_in.trk[$clog2(TRACKERS)-1:0]]   = i_dat_in.beat;
      evt_dat_beat[i_dat_in.trk[$clog2(TRACKERS)-1:0]] = 1'b1;
    end
    evt_dat_in   = evt_dat_in & dat_expect;
    evt_dat_beat = evt_dat_beat & dat_expect;
  end

  // Request intake and inbound credits
  pvh_req_in #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS)
  ) u_req_in (
      .i_clk          (i_clk),
      .i_rst_n        (core_rst_n_r),
      .i_cfg          (cfg),
      .i_req_valid    (i_req_valid),
      .o_req_ready    (req_ready),
      .i_req          (i_req),
      .o_req_crd      (req_crd),
      .i_rsp_in_valid (i_rsp_in_valid),
      .i_rsp_in_src   (i_rsp_in.src),
      .o_rsp_in_ok    (rsp_in_ok),
      .o_rsp_in_ready (rsp_in_ready),
      .o_rsp_in_crd   (rsp_in_crd),
      .i_dat_in_valid (i_dat_in_valid && !dat_in_hold),
      .i_dat_in_src   (i_dat_in.src),
      .o_dat_in_ok    (dat_in_ok),
      .o_dat_in_ready (dat_in_ready),
      .o_dat_in_crd   (dat_in_crd),
      .i_io_valid     (io_req_valid),
      .o_io_ready     (io_req_ready),
      .i_io_req       (io_req),
      .o_io_trk       (io_req_trk),
      .i_ras_valid    (ras_req_valid),
      .o_ras_ready    (ras_req_ready),
      .i_ras_req      (ras_req),
      .o_ras_trk      (ras_req_trk),
      .o_pick         (pick),
      .i_alloc_trk    (alloc_trk),
      .i_alloc_avail  (alloc_avail),
      .o_alloc_valid  (alloc_valid),
      .o_alloc        (alloc),
      .o_alloc_tracker(alloc_tracker),
      .i_free_valid   (free_valid),
      .i_free_pool    (free_pool),
      .i_free_amo     (free_amo),
      .o_rsp_valid    (rin_valid),
      .i_rsp_ready    (rin_ready),
      .o_rsp          (rin),
      .o_err          (err[ERR_SRC_REQ_IN]),
      .o_err_cnt      (err_cnt[ERR_SRC_REQ_IN])
  );

  // Trackers
  pvh_tt #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS),
      .SETS    (SETS)
  ) u_tt (
      .i_clk             (i_clk),
      .i_rst_n           (core_rst_n_r),
      .i_cfg             (cfg),
      .i_pick            (pick),
      .o_alloc_trk       (alloc_trk),
      .o_alloc_avail     (alloc_avail),
      .i_alloc_valid     (alloc_valid),
      .i_alloc           (alloc),
      .i_alloc_tracker   (alloc_tracker),
      .o_free_valid      (free_valid),
      .o_free_trk        (free_trk),
      .o_free_pool       (free_pool),
      .o_free_amo        (free_amo),
      .o_pass_valid      (pass_valid),
      .i_pass_ready      (pass_ready),
      .o_pass            (pass),
      .o_pass_kill       (pass_kill),
      .o_pass_bad        (pass_bad),
      .i_act             (act),
      .i_install_valid   (install_valid),
      .i_install_set     (install_set),
      .i_install_way     (install_way),
      .i_way_free_valid  (way_free_valid),
      .i_way_free_set    (way_free_set),
      .i_vcrd_free       (vcrd_free),
      .i_rsp_in_valid    (rsp_in_fire),
      .i_rsp_in          (i_rsp_in),
      .i_evt_full        (evt_full),
      .i_evt_wr          (evt_wr),
      .i_evt_fwd         (evt_fwd),
      .i_evt_rsp         (evt_rsp),
      .i_evt_operand     (evt_operand),
      .i_evt_alu         (evt_alu),
      .i_evt_io          (evt_io),
      .i_evt_dat_in      (evt_dat_in),
      .i_evt_dat_beat    (evt_dat_beat),
      .i_dat_beat_src    (i_dat_in.src),
      .i_evt_stash_cancel(stash_cancel),
      .o_dat_expect      (dat_expect),
      .o_beat_drop       (beat_drop),
      .o_opnd_expect     (opnd_expect),
      .o_amo_go_valid    (amo_go_valid),
      .o_amo_go          (amo_go),
      .o_io_done_valid   (io_done_valid),
      .o_io_done_trk     (io_done_trk),
      .o_io_done_err     (io_done_err),
      .o_stash_kept      (stash_kept),
      .o_stash_dropped   (stash_dropped),
      .o_clear_valid     (clear_valid),
      .o_keep_valid      (keep_valid),
      .o_clear_trk       (clear_trk),
      .o_err             (err[ERR_SRC_TT]),
      .o_err_cnt         (err_cnt[ERR_SRC_TT])
  );

  // Directory cache pipeline
  pvh_dcache #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS),
      .SETS    (SETS)
  ) u_dcache (
      .i_clk           (i_clk),
      .i_rst_n         (core_rst_n_r),
      .i_cfg           (cfg),
      .i_pass_valid    (pass_valid),
      .o_pass_ready    (pass_ready),
      .i_pass          (pass),
      .i_pass_kill     (pass_kill),
      .i_pass_bad      (pass_bad),
      .i_scrub_valid   (scrub_valid),
      .o_scrub_ready   (scrub_ready),
      .i_scrub_set     (scrub_set),
      .i_scrub_way     (scrub_way),
      .i_scrub_word    (scrub_word),
      .o_scrub_ue_valid(scrub_ue_valid),
      .o_scrub_ue_line (scrub_ue_line),
      .o_proto_valid   (proto_valid),
      .o_proto_pass    (proto_pass),
      .o_proto_hit     (proto_hit),
      .o_proto_entry   (proto_entry_in),
      .o_proto_ue      (proto_ue),
      .i_proto_entry   (proto_entry_out),
      .i_proto_we      (proto_we),
      .i_proto_act     (proto_act),
      .o_act           (act),
      .o_fill_req_valid(fill_req_valid),
      .o_fill_req      (fill_req),
      .i_vcrd_avail    (vcrd_avail),
      .o_vcrd_take     (vcrd_take),
      .o_vcrd_blk      (vcrd_blk),
      .o_victim_valid  (victim_valid),
      .i_victim_ready  (victim_ready),
      .o_victim        (victim),
      .i_fill_valid    (fill_valid),
      .o_fill_ready    (fill_ready),
      .i_fill          (fill),
      .o_probe_valid   (probe_valid),
      .o_probe_blk     (probe_blk),
      .i_probe_hit     (probe_hit),
      .o_post_valid    (post_valid),
      .o_post          (post),
      .o_install_valid (install_valid),
      .o_install_set   (install_set),
      .o_install_way   (install_way),
      .o_way_free_valid(way_free_valid),
      .o_way_free_set  (way_free_set),
      .o_err           (err[ERR_SRC_DCACHE]),
      .o_err_cnt       (err_cnt[ERR_SRC_DCACHE])
  );

  // Transition engine in D3
  pvh_proto #(
      .AGENTS(AGENTS)
  ) u_proto (
      .i_valid     (proto_valid),
      .i_pass      (proto_pass),
      .i_hit       (proto_hit),
      .i_entry     (proto_entry_in),
      .i_entry_ue  (proto_ue),
      .i_stash_en  (cfg.stash_en),
      .i_stash_mask(cfg.stash_mask),
      .o_entry     (proto_entry_out),
      .o_entry_we  (proto_we),
      .o_act       (proto_act),
      .o_err       (err[ERR_SRC_PROTO]),
      .o_err_cnt   (err_cnt[ERR_SRC_PROTO])
  );

  // Directory memory
  pvh_dmem #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS),
      .SETS    (SETS)
  ) u_dmem (
      .i_clk           (i_clk),
      .i_rst_n         (core_rst_n_r),
      .i_cfg           (cfg),
      .i_fill_req_valid(fill_req_valid),
      .i_fill_req      (fill_req),
      .o_vcrd_avail    (vcrd_avail),
      .i_vcrd_take     (vcrd_take),
      .i_vcrd_blk      (vcrd_blk),
      .o_vcrd_free     (vcrd_free),
      .i_victim_valid  (victim_valid),
      .o_victim_ready  (victim_ready),
      .i_victim        (victim),
      .o_fill_valid    (fill_valid),
      .i_fill_ready    (fill_ready),
      .o_fill          (fill),
      .i_probe_valid   (probe_valid),
      .i_probe_blk     (probe_blk),
      .o_probe_hit     (probe_hit),
      .i_post_valid    (post_valid),
      .i_post          (post),
      .i_sweep_start   (sweep_start),
      .o_sweep_busy    (sweep_busy),
      .o_sweep_done    (sweep_done),
      .o_rd_valid      (br_valid),
      .i_rd_ready      (br_ready),
      .o_rd_addr       (br_addr),
      .o_rd_idx        (br_idx),
      .i_rdata_valid   (brd_valid),
      .i_rdata         (brd),
      .o_wr_valid      (bw_valid),
      .i_wr_ready      (bw_ready),
      .o_wr_addr       (bw_addr),
      .o_wr_idx        (bw_idx),
      .o_wr_strb       (bw_strb),
      .o_wr_data       (bw_data),
      .i_wr_done_valid (bw_done_valid),
      .i_wr_done_idx   (bw_done_idx),
      .o_err           (err[ERR_SRC_DMEM]),
      .o_err_cnt       (err_cnt[ERR_SRC_DMEM])
  );

  // Memory master
  pvh_axim #(
      .TRACKERS  (TRACKERS),
      .AXI_READS (AXI_READS),
      .AXI_WRITES(AXI_WRITES)
  ) u_axim (
      .i_clk          (i_clk),
      .i_rst_n        (core_rst_n_r),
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
      .o_awvalid      (m_awvalid),
      .i_awready      (i_m_awready),
      .o_awid         (o_m_awid),
      .o_awaddr       (o_m_awaddr),
      .o_awlen        (o_m_awlen),
      .o_awsize       (o_m_awsize),
      .o_awburst      (o_m_awburst),
      .o_wvalid       (m_wvalid),
      .i_wready       (i_m_wready),
      .o_wdata        (o_m_wdata),
      .o_wstrb        (o_m_wstrb),
      .o_wlast        (o_m_wlast),
      .o_wuser        (o_m_wuser),
      .i_bvalid       (i_m_bvalid),
      .o_bready       (m_bready),
      .i_bid          (i_m_bid),
      .i_bresp        (i_m_bresp),
      .o_arvalid      (m_arvalid),
      .i_arready      (i_m_arready),
      .o_arid         (o_m_arid),
      .o_araddr       (o_m_araddr),
      .o_arlen        (o_m_arlen),
      .o_arsize       (o_m_arsize),
      .o_arburst      (o_m_arburst),
      .i_rvalid       (i_m_rvalid && !lr_hold),
      .o_rready       (m_rready),
      .i_rid          (i_m_rid),
      .i_rdata        (i_m_rdata),
      .i_rresp        (i_m_rresp),
      .i_rlast        (i_m_rlast),
      .i_ruser        (i_m_ruser),
      .o_err          (err[ERR_SRC_AXIM]),
      .o_err_cnt      (err_cnt[ERR_SRC_AXIM])
  );

  // Line data slots. The slot clear takes the pick, which pvh_data
  // registers, so the clear lands in the allocation register's cycle. An
  // I/O write's first beat reaches the slot in that cycle and must find it
  // cleared already.
  pvh_data #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS)
  ) u_data (
      .i_clk              (i_clk),
      .i_rst_n            (core_rst_n_r),
      .i_alloc_valid      (pick || clear_valid),
      .i_alloc_trk        (pick ? alloc_trk : clear_trk),
      .i_keep_valid       (keep_valid),
      .i_keep_trk         (clear_trk),
      .i_act              (act),
      .i_lr_valid         (lr_valid),
      .i_lr               (lr),
      .o_lr_hold          (lr_hold),
      .o_dat_in_hold      (dat_in_hold),
      .i_dat_in_valid     (dat_in_fire && !dat_in_is_operand),
      .i_dat_in           (i_dat_in),
      .i_dat_expect       (dat_expect),
      .i_dat_drop         (beat_drop),
      .i_io_wr_valid      (io_wr_valid),
      .i_io_wr_trk        (io_wr_trk),
      .i_io_wr_beat       (io_wr_beat),
      .i_io_wr_data       (io_wr_data),
      .i_io_wr_strb       (io_wr_strb),
      .i_io_wr_last       (io_wr_last),
      .i_io_rd_valid      (io_rd_valid),
      .o_io_rd_ready      (io_rd_ready),
      .i_io_rd_trk        (io_rd_trk),
      .i_io_rd_beat       (io_rd_beat),
      .o_io_rd_data_valid (io_rd_data_valid),
      .o_io_rd_data       (io_rd_data),
      .o_io_rd_poison     (io_rd_poison),
      .i_amo_rd_valid     (amo_rd_valid),
      .o_amo_rd_ready     (amo_rd_ready),
      .i_amo_rd_trk       (amo_rd_trk),
      .i_amo_rd_beat      (amo_rd_beat),
      .o_amo_rd_data_valid(amo_rd_data_valid),
      .o_amo_rd_data      (amo_rd_data),
      .o_amo_rd_poison    (amo_rd_poison),
      .i_amo_wr_valid     (amo_wr_valid),
      .i_amo_wr_trk       (amo_wr_trk),
      .i_amo_wr_dword     (amo_wr_dword),
      .i_amo_wr_en        (amo_wr_en),
      .i_amo_wr_data      (amo_wr_data),
      .i_amo_res_valid    (amo_res_valid),
      .o_amo_res_ready    (amo_res_ready),
      .i_amo_res          (amo_res),
      .o_lw_valid         (lw_valid),
      .i_lw_ready         (lw_ready),
      .o_lw               (lw),
      .o_dat_out_valid    (dat_out_valid),
      .i_dat_out_ready    (i_dat_out_ready),
      .o_dat_out          (o_dat_out),
      .i_dat_out_crd      (i_dat_out_crd),
      .o_evt_full         (evt_full),
      .o_evt_wr           (evt_wr),
      .o_evt_stash_cancel (stash_cancel),
      .o_err              (err[ERR_SRC_DATA]),
      .o_err_cnt          (err_cnt[ERR_SRC_DATA])
  );

  // Forwards and responses
  pvh_fwd #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS)
  ) u_fwd (
      .i_clk      (i_clk),
      .i_rst_n    (core_rst_n_r),
      .i_act      (act),
      .i_rin_valid(rin_valid),
      .o_rin_ready(rin_ready),
      .i_rin      (rin),
      .o_fwd_valid(fwd_valid),
      .i_fwd_ready(i_fwd_ready),
      .o_fwd      (o_fwd),
      .i_fwd_crd  (i_fwd_crd),
      .o_rsp_valid(rsp_out_valid),
      .i_rsp_ready(i_rsp_out_ready),
      .o_rsp      (o_rsp_out),
      .i_rsp_crd  (i_rsp_out_crd),
      .o_evt_fwd  (evt_fwd),
      .o_evt_rsp  (evt_rsp)
  );

  // Far atomics
  pvh_atomic #(
      .TRACKERS(TRACKERS)
  ) u_atomic (
      .i_clk          (i_clk),
      .i_rst_n        (core_rst_n_r),
      .i_opnd_valid   (dat_in_fire && dat_in_is_operand),
      .i_opnd         (i_dat_in),
      .i_opnd_expect  (opnd_expect),
      .i_go_valid     (amo_go_valid),
      .i_go           (amo_go),
      .o_rd_valid     (amo_rd_valid),
      .i_rd_ready     (amo_rd_ready),
      .o_rd_trk       (amo_rd_trk),
      .o_rd_beat      (amo_rd_beat),
      .i_rd_data_valid(amo_rd_data_valid),
      .i_rd_data      (amo_rd_data),
      .i_rd_poison    (amo_rd_poison),
      .o_wr_valid     (amo_wr_valid),
      .o_wr_trk       (amo_wr_trk),
      .o_wr_dword     (amo_wr_dword),
      .o_wr_en        (amo_wr_en),
      .o_wr_data      (amo_wr_data),
      .o_res_valid    (amo_res_valid),
      .i_res_ready    (amo_res_ready),
      .o_res          (amo_res),
      .o_evt_operand  (evt_operand),
      .o_evt_alu      (evt_alu),
      .o_err          (err[ERR_SRC_ATOMIC]),
      .o_err_cnt      (err_cnt[ERR_SRC_ATOMIC])
  );

  // I/O coherent slave
  pvh_iocoh #(
      .TRACKERS(TRACKERS)
  ) u_iocoh (
      .i_clk          (i_clk),
      .i_rst_n        (core_rst_n_r),
      .i_cfg          (cfg),
      .i_awvalid      (i_s_awvalid),
      .o_awready      (s_awready),
      .i_awid         (i_s_awid),
      .i_awaddr       (i_s_awaddr),
      .i_awlen        (i_s_awlen),
      .i_awsize       (i_s_awsize),
      .i_awburst      (i_s_awburst),
      .i_awuser       (i_s_awuser),
      .i_wvalid       (i_s_wvalid),
      .o_wready       (s_wready),
      .i_wdata        (i_s_wdata),
      .i_wstrb        (i_s_wstrb),
      .i_wlast        (i_s_wlast),
      .o_bvalid       (s_bvalid),
      .i_bready       (i_s_bready),
      .o_bid          (o_s_bid),
      .o_bresp        (o_s_bresp),
      .i_arvalid      (i_s_arvalid),
      .o_arready      (s_arready),
      .i_arid         (i_s_arid),
      .i_araddr       (i_s_araddr),
      .i_arlen        (i_s_arlen),
      .i_arsize       (i_s_arsize),
      .i_arburst      (i_s_arburst),
      .o_rvalid       (s_rvalid),
      .i_rready       (i_s_rready),
      .o_rid          (o_s_rid),
      .o_rdata        (o_s_rdata),
      .o_rresp        (o_s_rresp),
      .o_rlast        (o_s_rlast),
      .o_req_valid    (io_req_valid),
      .i_req_ready    (io_req_ready),
      .o_req          (io_req),
      .i_req_trk      (io_req_trk),
      .o_wr_valid     (io_wr_valid),
      .o_wr_trk       (io_wr_trk),
      .o_wr_beat      (io_wr_beat),
      .o_wr_data      (io_wr_data),
      .o_wr_strb      (io_wr_strb),
      .o_wr_last      (io_wr_last),
      .o_rd_valid     (io_rd_valid),
      .i_rd_ready     (io_rd_ready),
      .o_rd_trk       (io_rd_trk),
      .o_rd_beat      (io_rd_beat),
      .i_rd_data_valid(io_rd_data_valid),
      .i_rd_data      (io_rd_data),
      .i_rd_poison    (io_rd_poison),
      .i_done_valid   (io_done_valid),
      .i_done_trk     (io_done_trk),
      .i_done_err     (io_done_err),
      .o_evt_io       (evt_io),
      .o_err          (err[ERR_SRC_IOCOH]),
      .o_err_cnt      (err_cnt[ERR_SRC_IOCOH])
  );

  // Registers, errors, maintenance and scrubbing. pvh_ras takes the pin's
  // reset, not the core reset, because APB must work from the first cycle
  // after reset.
  pvh_ras #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS),
      .SETS    (SETS)
  ) u_ras (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .o_prdata        (o_prdata),
      .o_pready        (pready),
      .o_pslverr       (o_pslverr),
      .o_irq           (o_irq),
      .o_cfg           (cfg),
      .o_sweep_start   (sweep_start),
      .i_sweep_busy    (sweep_busy),
      .i_sweep_done    (sweep_done),
      .o_req_valid     (ras_req_valid),
      .i_req_ready     (ras_req_ready),
      .o_req           (ras_req),
      .i_op_done       (free_valid && (free_pool == POOL_RAS)),
      .o_scrub_valid   (scrub_valid),
      .i_scrub_ready   (scrub_ready),
      .o_scrub_set     (scrub_set),
      .o_scrub_way     (scrub_way),
      .o_scrub_word    (scrub_word),
      .i_scrub_ue_valid(scrub_ue_valid),
      .i_scrub_ue_line (scrub_ue_line),
      .i_err           (err),
      .i_err_cnt       (err_cnt),
      .i_stash_kept    (stash_kept),
      .i_stash_dropped (stash_dropped),
      .i_stash_cancel  (|stash_cancel),
      .i_stash_refused (act.valid && act.stash_refused)
  );

  // Reset gate. The units' valids, readies and credits come from registers
  // with a synchronous reset, which the core reset reaches a cycle after the
  // pin, so we gate them with i_rst_n to hold them low in the first two reset
  // cycles and at power-up as well.
  assign o_req_ready     = i_rst_n && req_ready;
  assign o_req_crd       = i_rst_n ? req_crd : '0;
  assign o_fwd_valid     = i_rst_n && fwd_valid;
  assign o_rsp_out_valid = i_rst_n && rsp_out_valid;
  assign o_rsp_in_ready  = i_rst_n && rsp_in_ready;
  assign o_rsp_in_crd    = i_rst_n ? rsp_in_crd : '0;
  assign o_dat_out_valid = i_rst_n && dat_out_valid;
  assign o_dat_in_ready  = i_rst_n && dat_in_ready && !dat_in_hold;
  assign o_dat_in_crd    = i_rst_n ? dat_in_crd : '0;
  assign o_m_awvalid     = i_rst_n && m_awvalid;
  assign o_m_wvalid      = i_rst_n && m_wvalid;
  assign o_m_bready      = i_rst_n && m_bready;
  assign o_m_arvalid     = i_rst_n && m_arvalid;
  assign o_m_rready      = i_rst_n && m_rready && !lr_hold;
  assign o_s_awready     = i_rst_n && s_awready;
  assign o_s_wready      = i_rst_n && s_wready;
  assign o_s_bvalid      = i_rst_n && s_bvalid;
  assign o_s_arready     = i_rst_n && s_arready;
  assign o_s_rvalid      = i_rst_n && s_rvalid;
  assign o_pready        = i_rst_n && pready;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_reset_outputs_low :
  assert property (@(posedge i_clk) !i_rst_n |->
      !(o_req_ready || o_fwd_valid || o_rsp_out_valid || o_rsp_in_ready || o_dat_out_valid ||
        o_dat_in_ready || o_m_awvalid || o_m_wvalid || o_m_bready || o_m_arvalid || o_m_rready ||
        o_s_awready || o_s_wready || o_s_bvalid || o_s_arready || o_s_rvalid || o_pready) &&
      (o_req_crd == '0) && (o_rsp_in_crd == '0) && (o_dat_in_crd == '0));

  // The units see the reset a cycle late, so it must last two cycles
  a_reset_two_cycles :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> $past(!i_rst_n, 2));
`endif

endmodule
