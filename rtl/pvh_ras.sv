// APB registers, error log and counters of the home, with the configuration
// registers, the maintenance engine and the scrubber in submodules. APB
// accesses have no wait states: read data is taken in the setup phase, and
// the address is registered there too, so that writes decode from a flop.
// Error events from every unit are counted per type, and the first one is
// kept with its address. Stash replies and drops are counted beside them.
module pvh_ras
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SETS = FULL_SETS
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    output logic [          31:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq,

    // Register values
    output cfg_t o_cfg,

    // Boot sweep
    output logic o_sweep_start,
    input  logic i_sweep_busy,
    input  logic i_sweep_done,

    // Flush, invalidate and recovery operations
    output logic     o_req_valid,
    input  logic     i_req_ready,
    output int_req_t o_req,
    input  logic     i_op_done,

    // Scrubber
    output logic       o_scrub_valid,
    input  logic       i_scrub_ready,
    output set_t       o_scrub_set,
    output way_t       o_scrub_way,
    output logic       o_scrub_word,
    input  logic       i_scrub_ue_valid,
    input  line_addr_t i_scrub_ue_line,

    // Error events
    input err_evt_t [ERR_SRCS-1:0] i_err,
    input err_cnt_t [ERR_SRCS-1:0] i_err_cnt,

    // Stash events
    input logic i_stash_kept,
    input logic i_stash_dropped,
    input logic i_stash_cancel,
    input logic i_stash_refused
);

  localparam int unsigned SRC_CNT_W = ERR_CNT_W + unsigned'($clog2(ERR_SRCS + 1));
  localparam int unsigned TOTAL_W = ERR_CNT_W + unsigned'($clog2(ERR_SRCS * ERR_TYPES + 1));
  localparam int unsigned TREE_N = 1 << $clog2(ERR_SRCS * ERR_TYPES);
  localparam int unsigned MAINT_GO = 31;
  localparam int unsigned FIRST_VALID = 8;
  localparam int unsigned FIRST_OVF = 9;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned STASH_CNTS = 2;
  localparam int unsigned STASH_KEPT = 0;
  localparam int unsigned STASH_DROPPED = 1;

  // Build checks
  if ((TRACKERS < RAS_TRK_CAP) || (AGENTS > AGENTS_MAX) || (SETS > (1 << SET_W_MAX))) begin : g_bad_build
    $error("pvh_ras: unsupported build size");
  end

  logic live_r;

  // Error log state
  logic [ERR_TYPES-1:0] err_status_r;
  logic [ERR_TYPES-1:0] err_irq_en_r;
  err_type_e err_first_kind_r;
  logic err_first_valid_r;
  logic err_first_ovf_r;
  line_addr_t err_addr_r;
  logic [15:0] err_info_r;
  logic [31:0] err_count_r[ERR_TYPES];
  logic [31:0] err_lost_r;
  logic irq_r;

  // Stash counters
  logic [31:0] stash_count_r[STASH_CNTS];

  // Submodule outputs
  line_addr_t maint_addr;
  line_addr_t maint_end;
  logic sweep_done;
  logic maint_busy;
  logic maint_op;
  logic maint_range;
  logic ueq_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // APB decode
  // ---------------------------------------------------------------------
  logic apb_setup;
  logic apb_wr;
  logic [31:0] rd_data;
  logic rd_mapped;
  logic cnt_sel;
  logic [2:0] cnt_idx;
  logic [APB_ADDR_W-1:0] cnt_off;
  logic [APB_ADDR_W-1:0] paddr_r;
  logic cnt_sel_r;
  logic [2:0] cnt_idx_r;

  assign apb_setup = i_psel && !i_penable;
  assign apb_wr = i_psel && i_penable && i_pwrite && live_r;
  assign cnt_off = i_paddr - REG_ERR_COUNT0;
  assign cnt_sel = (i_paddr >= REG_ERR_COUNT0) &&
      (i_paddr < REG_ERR_COUNT0 + APB_ADDR_W'(4 * ERR_TYPES)) && (i_paddr[1:0] == 2'b00);
  assign cnt_idx = cnt_off[4:2];

  // The address stays on the bus through the access phase, so writes take
  // it from this register and only the read data sees the port. It is not
  // reset, so that a setup phase in the last reset cycle still names the
  // register that its access phase writes. Nothing reads it outside an
  // access phase.
  always_ff @(posedge i_clk) begin
    if (apb_setup) begin
      paddr_r   <= i_paddr;
      cnt_sel_r <= cnt_sel;
      cnt_idx_r <= cnt_idx;
    end
  end

  always_comb begin
    rd_data   = '0;
    rd_mapped = 1'b1;
    case (i_paddr)
      REG_ID: rd_data = HN_ID;
      REG_CTRL: begin
        rd_data[CTRL_ENABLE] = o_cfg.enable;
        rd_data[CTRL_SCRUB]  = o_cfg.scrub_en;
      end
      REG_STATUS: rd_data = {28'd0, maint_busy, o_cfg.enable, sweep_done, i_sweep_busy};
      REG_DIR_BASE_LO: rd_data = {o_cfg.dir_base[31:6], 6'd0};
      REG_DIR_BASE_HI: rd_data = 32'(o_cfg.dir_base[AXI_ADDR_W-1:32]);
      REG_DIR_BLOCKS: rd_data = o_cfg.dir_blocks;
      REG_RESERVE: rd_data = {12'd0, o_cfg.resv_c2, 4'd0, o_cfg.resv_c1, 4'd0, o_cfg.resv_wb};
      REG_AGE_LIMIT: rd_data = 32'(o_cfg.age_limit);
      REG_TIMEOUT: rd_data = 32'(o_cfg.timeout);
      REG_SLICE: rd_data = 32'(o_cfg.slice);
      REG_HASH0_LO: rd_data = o_cfg.hash0[31:0];
      REG_HASH0_HI: rd_data = 32'(o_cfg.hash0[LIDX_W-1:32]);
      REG_HASH1_LO: rd_data = o_cfg.hash1[31:0];
      REG_HASH1_HI: rd_data = 32'(o_cfg.hash1[LIDX_W-1:32]);
      REG_HASH2_LO: rd_data = o_cfg.hash2[31:0];
      REG_HASH2_HI: rd_data = 32'(o_cfg.hash2[LIDX_W-1:32]);
      REG_ERR_STATUS: rd_data = 32'(err_status_r);
      REG_ERR_IRQ_EN: rd_data = 32'(err_irq_en_r);
      REG_ERR_FIRST: rd_data = {22'd0, err_first_ovf_r, err_first_valid_r, 5'd0, err_first_kind_r};
      REG_ERR_ADDR_LO: rd_data = err_addr_r[31:0];
      REG_ERR_ADDR_HI: rd_data = 32'(err_addr_r[LINE_W-1:32]);
      REG_ERR_INFO: rd_data = 32'(err_info_r);
      REG_ERR_LOST: rd_data = err_lost_r;
      REG_MAINT_CMD: rd_data = {maint_busy, 29'd0, maint_range, maint_op};
      REG_MAINT_ADDR_LO: rd_data = maint_addr[31:0];
      REG_MAINT_ADDR_HI: rd_data = 32'(maint_addr[LINE_W-1:32]);
      REG_MAINT_END_LO: rd_data = maint_end[31:0];
      REG_MAINT_END_HI: rd_data = 32'(maint_end[LINE_W-1:32]);
      REG_SCRUB_RATE: rd_data = 32'(o_cfg.scrub_rate);
      REG_STASH_CTRL: rd_data = 32'(o_cfg.stash_en);
      REG_STASH_MASK: rd_data = o_cfg.stash_mask[31:0];
      REG_STASH_MASK_HI: rd_data = o_cfg.stash_mask[63:32];
      REG_STASH_KEPT: rd_data = stash_count_r[STASH_KEPT];
      REG_STASH_DROPPED: rd_data = stash_count_r[STASH_DROPPED];
      default: begin
        if (cnt_sel) begin
          for (int unsigned t = 0; t < ERR_TYPES; t++) begin
            if (cnt_idx == 3'(t)) begin
              rd_data = err_count_r[t];
            end
          end
        end else begin
          rd_mapped = 1'b0;
        end
      end
    endcase
  end

  logic [31:0] prdata_r;
  logic pslverr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else if (apb_setup) begin
      prdata_r  <= rd_data;
      pslverr_r <= !rd_mapped;
    end else if (!i_psel) begin
      pslverr_r <= 1'b0;
    end
  end

  assign o_prdata  = prdata_r;
  assign o_pslverr = pslverr_r;
  assign o_pready  = live_r;

  // ---------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------
  pvh_ras_regs #(
      .AGENTS(AGENTS)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr         (apb_wr),
      .i_addr       (paddr_r),
      .i_wdata      (i_pwdata),
      .o_cfg        (o_cfg),
      .o_maint_addr (maint_addr),
      .o_maint_end  (maint_end),
      .o_sweep_start(o_sweep_start),
      .i_sweep_done (i_sweep_done),
      .o_sweep_done (sweep_done)
  );

  // ---------------------------------------------------------------------
  // Error log. Events from several units may arrive in one cycle; every
  // one is counted and the lowest source index is the first. The sums and
  // the first pick are registered before they reach the log, so an event
  // shows in the registers two cycles after its unit reports it.
  // ---------------------------------------------------------------------
  logic [SRC_CNT_W-1:0] type_cnt[ERR_TYPES];
  logic [TOTAL_W-1:0] total_cnt;
  err_evt_t first_evt;
  logic [SRC_CNT_W-1:0] type_cnt_r[ERR_TYPES];
  logic [TOTAL_W-1:0] total_r;
  err_evt_t first_r;
  logic [ERR_TYPES-1:0] type_seen;
  logic first_clear;
  logic ovf_clear;
  logic first_held;
  logic first_take;
  logic lost_clear;
  logic unrecorded;

  // Sum and pick. The sums are pairwise trees, so their depth grows with
  // the log of the number of counts.
  function automatic logic [TOTAL_W-1:0] tree_sum(logic [TREE_N-1:0][TOTAL_W-1:0] leaf);
    logic [TREE_N-1:0][TOTAL_W-1:0] node;
    node = leaf;
    for (int unsigned step = 1; step < TREE_N; step = step * 2) begin
      for (int unsigned i = 0; i + step < TREE_N; i = i + 2 * step) begin
        node[i] = node[i] + node[i+step];
      end
    end
    return node[0];
  endfunction

  always_comb begin
    logic [TREE_N-1:0][TOTAL_W-1:0] leaf_all;
    logic [TREE_N-1:0][TOTAL_W-1:0] leaf_type;

    first_evt = '0;
    for (int s = ERR_SRCS - 1; s >= 0; s--) begin
      if (i_err[s].valid) begin
        first_evt = i_err[s];
      end
    end

    leaf_all = '0;
    for (int unsigned t = 0; t < ERR_TYPES; t++) begin
      leaf_type = '0;
      for (int unsigned s = 0; s < ERR_SRCS; s++) begin
        leaf_type[s] = TOTAL_W'(i_err_cnt[s][t]);
        leaf_all[t*ERR_SRCS+s] = TOTAL_W'(i_err_cnt[s][t]);
      end
      type_cnt[t] = SRC_CNT_W'(tree_sum(leaf_type));
    end
    total_cnt = tree_sum(leaf_all);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned t = 0; t < ERR_TYPES; t++) begin
        type_cnt_r[t] <= '0;
      end
      total_r <= '0;
      first_r <= '0;
    end else begin
      for (int unsigned t = 0; t < ERR_TYPES; t++) begin
        type_cnt_r[t] <= type_cnt[t];
      end
      total_r <= total_cnt;
      first_r <= first_evt;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < ERR_TYPES; t++) begin
      type_seen[t] = (type_cnt_r[t] != '0);
    end
  end

  // Status, first error and overflow
  assign first_clear = wr_at(paddr_r, REG_ERR_FIRST, apb_wr) && i_pwdata[FIRST_VALID];
  assign ovf_clear = wr_at(
      paddr_r, REG_ERR_FIRST, apb_wr
  ) && (i_pwdata[FIRST_VALID] || i_pwdata[FIRST_OVF]);
  assign first_held = err_first_valid_r && !first_clear;
  assign first_take = first_r.valid && !first_held;

  // More events counted than the one detail taken, if any
  assign unrecorded = (total_r > TOTAL_W'(first_take));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_status_r      <= '0;
      err_irq_en_r      <= '0;
      err_first_valid_r <= 1'b0;
      err_first_ovf_r   <= 1'b0;
      err_first_kind_r  <= ERR_CORRECTED;
      err_addr_r        <= '0;
      err_info_r        <= '0;
      irq_r             <= 1'b0;
    end else begin
      if (wr_at(paddr_r, REG_ERR_STATUS, apb_wr)) begin
        err_status_r <= (err_status_r & ~i_pwdata[ERR_TYPES-1:0]) | type_seen;
      end else begin
        err_status_r <= err_status_r | type_seen;
      end

      if (wr_at(paddr_r, REG_ERR_IRQ_EN, apb_wr)) begin
        err_irq_en_r <= i_pwdata[ERR_TYPES-1:0];
      end

      if (first_take) begin
        err_first_valid_r <= 1'b1;
        err_first_ovf_r   <= unrecorded;
        err_first_kind_r  <= first_r.kind;
        err_addr_r        <= first_r.addr;
        err_info_r        <= first_r.info;
      end else begin
        if (first_clear) begin
          err_first_valid_r <= 1'b0;
        end
        if (first_held && unrecorded) begin
          err_first_ovf_r <= 1'b1;
        end else if (ovf_clear) begin
          err_first_ovf_r <= 1'b0;
        end
      end

      irq_r <= ((err_status_r & err_irq_en_r) != '0);
    end
  end

  assign o_irq = irq_r;

  // Lost events: every counted event less the one ERR_FIRST takes. A detail
  // may come a cycle after its count, so the count can step down, but never
  // below zero. The add is split at bit 16 like the counters below, and the
  // step down can borrow from the high half. Both outcomes of the take are
  // formed ahead of the late clear and take.
  logic [HALF_W+1:0] lost_low[2];
  logic [HALF_W-1:0] lost_high;
  logic [HALF_W-1:0] lost_high_up;
  logic [HALF_W-1:0] lost_high_down;
  logic lost_full;
  logic [31:0] lost_keep[2];
  logic [31:0] lost_new[2];

  assign lost_clear = wr_at(paddr_r, REG_ERR_LOST, apb_wr);
  assign lost_high = err_lost_r[31:HALF_W];
  assign lost_high_up = lost_high + 1'b1;
  assign lost_high_down = lost_high - 1'b1;
  assign lost_full = (err_lost_r == '1);
  assign lost_low[0] = {2'b00, err_lost_r[HALF_W-1:0]} + (HALF_W + 2)'(total_r);
  assign lost_low[1] = {2'b00, err_lost_r[HALF_W-1:0]} + (HALF_W + 2)'(total_r) + '1;

  // Bit 17 of the low sum is its sign and bit 16 its carry
  always_comb begin
    for (int unsigned take = 0; take < 2; take++) begin
      if (lost_full) begin
        lost_keep[take] = '1;
      end else if (lost_low[take][HALF_W+1]) begin
        lost_keep[take] = (lost_high == '0) ? '0 : {lost_high_down, lost_low[take][HALF_W-1:0]};
      end else if (lost_low[take][HALF_W]) begin
        lost_keep[take] = (lost_high == '1) ? '1 : {lost_high_up, lost_low[take][HALF_W-1:0]};
      end else begin
        lost_keep[take] = {lost_high, lost_low[take][HALF_W-1:0]};
      end
    end
    lost_new[0] = 32'(total_r);
    lost_new[1] = (total_r == '0) ? '0 : 32'(total_r - 1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_lost_r <= '0;
    end else if (lost_clear) begin
      err_lost_r <= lost_new[first_take];
    end else begin
      err_lost_r <= lost_keep[first_take];
    end
  end

  // Saturating counters, cleared by any write. Each add is split at bit
  // 16: the carry out of the low half selects the high half or the high
  // half plus one, which is formed beside it. The clear selects last so the
  // APB decode stays off the adder.
  logic [31:0] count_next[ERR_TYPES];

  for (genvar t = 0; t < ERR_TYPES; t++) begin : g_count
    logic [HALF_W:0] low_sum;
    logic [HALF_W-1:0] high;
    logic [HALF_W-1:0] high_up;
    logic clear;

    assign low_sum = {1'b0, err_count_r[t][HALF_W-1:0]} + (HALF_W + 1)'(type_cnt_r[t]);
    assign high = err_count_r[t][31:HALF_W];
    assign high_up = high + 1'b1;
    assign clear = cnt_sel_r && (cnt_idx_r == 3'(unsigned'(t))) && apb_wr;

    always_comb begin
      if (!low_sum[HALF_W]) begin
        count_next[t] = {high, low_sum[HALF_W-1:0]};
      end else if (high == '1) begin
        count_next[t] = '1;
      end else begin
        count_next[t] = {high_up, low_sum[HALF_W-1:0]};
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        err_count_r[t] <= '0;
      end else if (clear) begin
        err_count_r[t] <= 32'(type_cnt_r[t]);
      end else begin
        err_count_r[t] <= count_next[t];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stash counters. The events are registered like the error counts, so a
  // write acts before the events that reach the counter in its cycle. A
  // cycle can bring one kept reply and up to three drops: a reply, a
  // cancelled DATA_STASH and a refused hint.
  // ---------------------------------------------------------------------
  logic [ 1:0] stash_add_r[STASH_CNTS];
  logic [31:0] stash_next [STASH_CNTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_add_r[STASH_KEPT]    <= '0;
      stash_add_r[STASH_DROPPED] <= '0;
    end else begin
      stash_add_r[STASH_KEPT] <= 2'(i_stash_kept);
      stash_add_r[STASH_DROPPED] <= 2'(i_stash_dropped) + 2'(i_stash_cancel) + 2'(i_stash_refused);
    end
  end

  for (genvar c = 0; c < STASH_CNTS; c++) begin : g_stash
    logic [HALF_W:0] low_sum;
    logic [HALF_W-1:0] high;
    logic [HALF_W-1:0] high_up;
    logic clear;

    assign low_sum = {1'b0, stash_count_r[c][HALF_W-1:0]} + (HALF_W + 1)'(stash_add_r[c]);
    assign high = stash_count_r[c][31:HALF_W];
    assign high_up = high + 1'b1;
    assign clear = wr_at(paddr_r, (c == STASH_KEPT) ? REG_STASH_KEPT : REG_STASH_DROPPED, apb_wr);

    always_comb begin
      if (!low_sum[HALF_W]) begin
        stash_next[c] = {high, low_sum[HALF_W-1:0]};
      end else if (high == '1) begin
        stash_next[c] = '1;
      end else begin
        stash_next[c] = {high_up, low_sum[HALF_W-1:0]};
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stash_count_r[c] <= '0;
      end else if (clear) begin
        stash_count_r[c] <= 32'(stash_add_r[c]);
      end else begin
        stash_count_r[c] <= stash_next[c];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Maintenance, recovery and scrubbing
  // ---------------------------------------------------------------------
  pvh_ras_maint u_maint (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_wr        (wr_at(paddr_r, REG_MAINT_CMD, apb_wr)),
      .i_cmd_op        (i_pwdata[0]),
      .i_cmd_range     (i_pwdata[1]),
      .i_cmd_go        (i_pwdata[MAINT_GO]),
      .i_cfg           (o_cfg),
      .i_maint_addr    (maint_addr),
      .i_maint_end     (maint_end),
      .o_busy          (maint_busy),
      .o_op            (maint_op),
      .o_range         (maint_range),
      .i_scrub_ue_valid(i_scrub_ue_valid),
      .i_scrub_ue_line (i_scrub_ue_line),
      .o_ueq_empty     (ueq_empty),
      .o_req_valid     (o_req_valid),
      .i_req_ready     (i_req_ready),
      .o_req           (o_req),
      .i_op_done       (i_op_done)
  );

  pvh_ras_scrub #(
      .SETS(SETS)
  ) u_scrub (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (o_cfg.enable && o_cfg.scrub_en && ueq_empty),
      .i_rate       (o_cfg.scrub_rate),
      .o_scrub_valid(o_scrub_valid),
      .i_scrub_ready(i_scrub_ready),
      .o_scrub_set  (o_scrub_set),
      .o_scrub_way  (o_scrub_way),
      .o_scrub_word (o_scrub_word)
  );

  // Decode bits that are not needed
  logic unused_bits;
  assign unused_bits = ^{cnt_off[APB_ADDR_W-1:5], cnt_off[1:0]};

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  // The split adds against whole ones
  logic [32:0] lost_whole;
  logic [31:0] lost_check;

  assign lost_whole = {1'b0, err_lost_r} + 33'(total_r);

  always_comb begin
    if (lost_full || lost_whole[32]) begin
      lost_check = '1;
    end else if (first_take && (lost_whole[31:0] != '0)) begin
      lost_check = lost_whole[31:0] - 1'b1;
    end else begin
      lost_check = lost_whole[31:0];
    end
  end

  a_lost_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_keep[first_take] == lost_check);

  for (genvar t = 0; t < ERR_TYPES; t++) begin : g_count_check
    logic [32:0] whole;

    assign whole = {1'b0, err_count_r[t]} + 33'(type_cnt_r[t]);

    a_count_split :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_next[t] == (whole[32] ? '1 : whole[31:0]));
  end

  for (genvar c = 0; c < STASH_CNTS; c++) begin : g_stash_check
    logic [32:0] whole;

    assign whole = {1'b0, stash_count_r[c]} + 33'(stash_add_r[c]);

    a_stash_split :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stash_next[c] == (whole[32] ? '1 : whole[31:0]));
  end

  a_apb_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> $past(
      i_psel
  ) && (i_paddr == paddr_r));
`endif

endmodule
