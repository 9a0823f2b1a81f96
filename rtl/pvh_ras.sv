// Registers, error log, maintenance engine and scrubber. APB accesses have
// no wait states and read data is taken in the setup phase. Error events
// from every unit are counted per type, and the first one is kept with its
// address. Flush and invalidate by line or by range, and recovery of lines
// that the scrubber found uncorrectable, go to pvh_req_in as internal
// requests, while the scrubber walks every set, way and word at the
// programmed rate.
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
    input err_cnt_t [ERR_SRCS-1:0] i_err_cnt
);

  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned UEQ_DEPTH = 8;
  localparam int unsigned OUT_W = 4;
  localparam int unsigned SRC_CNT_W = ERR_CNT_W + unsigned'($clog2(ERR_SRCS + 1));
  localparam int unsigned TOTAL_W = ERR_CNT_W + unsigned'($clog2(ERR_SRCS * ERR_TYPES + 1));
  localparam int unsigned TREE_N = 1 << $clog2(ERR_SRCS * ERR_TYPES);
  localparam logic [3:0] RESV_WB_RESET = 4'd2;
  localparam logic [3:0] RESV_C1_RESET = 4'd1;
  localparam logic [3:0] RESV_C2_RESET = 4'd1;
  localparam logic [15:0] AGE_LIMIT_RESET = 16'd256;
  localparam logic [15:0] SCRUB_RATE_RESET = 16'd1024;
  localparam int unsigned MAINT_GO = 31;
  localparam int unsigned FIRST_VALID = 8;
  localparam int unsigned FIRST_OVF = 9;
  localparam int unsigned ADDR_HI_W = LINE_W - 32;
  localparam int unsigned HASH_HI_W = LIDX_W - 32;
  localparam int unsigned BASE_HI_W = AXI_ADDR_W - 32;

  // Build checks
  if ((TRACKERS < RAS_TRK_CAP) || (AGENTS > AGENTS_MAX) || (SETS > (1 << SET_W_MAX))) begin : g_bad_build
    $error("pvh_ras: unsupported build size");
  end

  logic live_r;

  // Register state
  logic ctrl_enable_r;
  logic ctrl_scrub_r;
  logic sweep_start_r;
  logic sweep_done_r;
  logic sweep_done_d_r;
  logic [AXI_ADDR_W-1:6] dir_base_r;
  logic [31:0] dir_blocks_r;
  logic [3:0] resv_wb_r;
  logic [3:0] resv_c1_r;
  logic [3:0] resv_c2_r;
  logic [15:0] age_limit_r;
  logic [15:0] timeout_r;
  logic [HASH_W-1:0] slice_r;
  lidx_t hash_r[3];
  logic [ERR_TYPES-1:0] err_status_r;
  logic [ERR_TYPES-1:0] err_irq_en_r;
  err_type_e err_first_kind_r;
  logic err_first_valid_r;
  logic err_first_ovf_r;
  line_addr_t err_addr_r;
  logic [15:0] err_info_r;
  logic [31:0] err_count_r[ERR_TYPES];
  logic [31:0] err_lost_r;
  logic maint_op_r;
  logic maint_range_r;
  line_addr_t maint_addr_r;
  line_addr_t maint_end_r;
  logic [15:0] scrub_rate_r;
  logic irq_r;

  // Engines
  logic maint_busy_r;
  logic maint_issue_r;
  line_addr_t maint_cur_r;
  lidx_t maint_last_r;
  logic [OUT_W-1:0] outstanding_r;
  logic req_valid_r;
  int_req_t req_r;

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

  assign apb_setup = i_psel && !i_penable;
  assign apb_wr = i_psel && i_penable && i_pwrite && live_r;
  assign cnt_off = i_paddr - REG_ERR_COUNT0;
  assign cnt_sel = (i_paddr >= REG_ERR_COUNT0) &&
      (i_paddr < REG_ERR_COUNT0 + APB_ADDR_W'(4 * ERR_TYPES)) && (i_paddr[1:0] == 2'b00);
  assign cnt_idx = cnt_off[4:2];

  function automatic logic wr_at(logic [APB_ADDR_W-1:0] addr, logic [APB_ADDR_W-1:0] reg_addr,
                                 logic wr);
    return wr && (addr == reg_addr);
  endfunction

  always_comb begin
    rd_data   = '0;
    rd_mapped = 1'b1;
    case (i_paddr)
      REG_ID: rd_data = HN_ID;
      REG_CTRL: begin
        rd_data[CTRL_ENABLE] = ctrl_enable_r;
        rd_data[CTRL_SCRUB]  = ctrl_scrub_r;
      end
      REG_STATUS: rd_data = {28'd0, maint_busy_r, ctrl_enable_r, sweep_done_r, i_sweep_busy};
      REG_DIR_BASE_LO: rd_data = {dir_base_r[31:6], 6'd0};
      REG_DIR_BASE_HI: rd_data = 32'(dir_base_r[AXI_ADDR_W-1:32]);
      REG_DIR_BLOCKS: rd_data = dir_blocks_r;
      REG_RESERVE: rd_data = {12'd0, resv_c2_r, 4'd0, resv_c1_r, 4'd0, resv_wb_r};
      REG_AGE_LIMIT: rd_data = 32'(age_limit_r);
      REG_TIMEOUT: rd_data = 32'(timeout_r);
      REG_SLICE: rd_data = 32'(slice_r);
      REG_HASH0_LO: rd_data = hash_r[0][31:0];
      REG_HASH0_HI: rd_data = 32'(hash_r[0][LIDX_W-1:32]);
      REG_HASH1_LO: rd_data = hash_r[1][31:0];
      REG_HASH1_HI: rd_data = 32'(hash_r[1][LIDX_W-1:32]);
      REG_HASH2_LO: rd_data = hash_r[2][31:0];
      REG_HASH2_HI: rd_data = 32'(hash_r[2][LIDX_W-1:32]);
      REG_ERR_STATUS: rd_data = 32'(err_status_r);
      REG_ERR_IRQ_EN: rd_data = 32'(err_irq_en_r);
      REG_ERR_FIRST: rd_data = {22'd0, err_first_ovf_r, err_first_valid_r, 5'd0, err_first_kind_r};
      REG_ERR_ADDR_LO: rd_data = err_addr_r[31:0];
      REG_ERR_ADDR_HI: rd_data = 32'(err_addr_r[LINE_W-1:32]);
      REG_ERR_INFO: rd_data = 32'(err_info_r);
      REG_ERR_LOST: rd_data = err_lost_r;
      REG_MAINT_CMD: rd_data = {maint_busy_r, 29'd0, maint_range_r, maint_op_r};
      REG_MAINT_ADDR_LO: rd_data = maint_addr_r[31:0];
      REG_MAINT_ADDR_HI: rd_data = 32'(maint_addr_r[LINE_W-1:32]);
      REG_MAINT_END_LO: rd_data = maint_end_r[31:0];
      REG_MAINT_END_HI: rd_data = 32'(maint_end_r[LINE_W-1:32]);
      REG_SCRUB_RATE: rd_data = 32'(scrub_rate_r);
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
  logic sweep_go;

  assign sweep_go = wr_at(i_paddr, REG_CTRL, apb_wr) && i_pwdata[CTRL_SWEEP];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_enable_r <= 1'b0;
      ctrl_scrub_r  <= 1'b0;
      sweep_start_r <= 1'b0;
      dir_base_r    <= '0;
      dir_blocks_r  <= '0;
      resv_wb_r     <= RESV_WB_RESET;
      resv_c1_r     <= RESV_C1_RESET;
      resv_c2_r     <= RESV_C2_RESET;
      age_limit_r   <= AGE_LIMIT_RESET;
      timeout_r     <= '0;
      slice_r       <= '0;
      hash_r        <= '{default: '0};
      err_irq_en_r  <= '0;
      maint_addr_r  <= '0;
      maint_end_r   <= '0;
      scrub_rate_r  <= SCRUB_RATE_RESET;
    end else begin
      sweep_start_r <= sweep_go;
      if (wr_at(i_paddr, REG_CTRL, apb_wr)) begin
        ctrl_enable_r <= i_pwdata[CTRL_ENABLE];
        ctrl_scrub_r  <= i_pwdata[CTRL_SCRUB];
      end
      if (wr_at(i_paddr, REG_DIR_BASE_LO, apb_wr)) begin
        dir_base_r[31:6] <= i_pwdata[31:6];
      end
      if (wr_at(i_paddr, REG_DIR_BASE_HI, apb_wr)) begin
        dir_base_r[AXI_ADDR_W-1:32] <= i_pwdata[BASE_HI_W-1:0];
      end
      if (wr_at(i_paddr, REG_DIR_BLOCKS, apb_wr)) begin
        dir_blocks_r <= i_pwdata;
      end
      if (wr_at(i_paddr, REG_RESERVE, apb_wr)) begin
        resv_wb_r <= i_pwdata[3:0];
        resv_c1_r <= i_pwdata[11:8];
        resv_c2_r <= i_pwdata[19:16];
      end
      if (wr_at(i_paddr, REG_AGE_LIMIT, apb_wr)) begin
        age_limit_r <= i_pwdata[15:0];
      end
      if (wr_at(i_paddr, REG_TIMEOUT, apb_wr)) begin
        timeout_r <= i_pwdata[15:0];
      end
      if (wr_at(i_paddr, REG_SLICE, apb_wr)) begin
        slice_r <= i_pwdata[HASH_W-1:0];
      end
      if (wr_at(i_paddr, REG_HASH0_LO, apb_wr)) begin
        hash_r[0][31:0] <= i_pwdata;
      end
      if (wr_at(i_paddr, REG_HASH0_HI, apb_wr)) begin
        hash_r[0][LIDX_W-1:32] <= i_pwdata[HASH_HI_W-1:0];
      end
      if (wr_at(i_paddr, REG_HASH1_LO, apb_wr)) begin
        hash_r[1][31:0] <= i_pwdata;
      end
      if (wr_at(i_paddr, REG_HASH1_HI, apb_wr)) begin
        hash_r[1][LIDX_W-1:32] <= i_pwdata[HASH_HI_W-1:0];
      end
      if (wr_at(i_paddr, REG_HASH2_LO, apb_wr)) begin
        hash_r[2][31:0] <= i_pwdata;
      end
      if (wr_at(i_paddr, REG_HASH2_HI, apb_wr)) begin
        hash_r[2][LIDX_W-1:32] <= i_pwdata[HASH_HI_W-1:0];
      end
      if (wr_at(i_paddr, REG_ERR_IRQ_EN, apb_wr)) begin
        err_irq_en_r <= i_pwdata[ERR_TYPES-1:0];
      end
      if (wr_at(i_paddr, REG_MAINT_ADDR_LO, apb_wr)) begin
        maint_addr_r[31:0] <= i_pwdata;
      end
      if (wr_at(i_paddr, REG_MAINT_ADDR_HI, apb_wr)) begin
        maint_addr_r[LINE_W-1:32] <= i_pwdata[ADDR_HI_W-1:0];
      end
      if (wr_at(i_paddr, REG_MAINT_END_LO, apb_wr)) begin
        maint_end_r[31:0] <= i_pwdata;
      end
      if (wr_at(i_paddr, REG_MAINT_END_HI, apb_wr)) begin
        maint_end_r[LINE_W-1:32] <= i_pwdata[ADDR_HI_W-1:0];
      end
      if (wr_at(i_paddr, REG_SCRUB_RATE, apb_wr)) begin
        scrub_rate_r <= i_pwdata[15:0];
      end
    end
  end

  assign o_sweep_start = sweep_start_r;

  // Done is taken on its rising edge, so a level or a pulse both work
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_done_r   <= 1'b0;
      sweep_done_d_r <= 1'b0;
    end else begin
      sweep_done_d_r <= i_sweep_done;
      if (sweep_start_r) begin
        sweep_done_r <= 1'b0;
      end else if (i_sweep_done && !sweep_done_d_r) begin
        sweep_done_r <= 1'b1;
      end
    end
  end

  always_comb begin
    o_cfg            = '0;
    o_cfg.enable     = ctrl_enable_r;
    o_cfg.scrub_en   = ctrl_scrub_r;
    o_cfg.dir_base   = {dir_base_r, 6'd0};
    o_cfg.dir_blocks = dir_blocks_r;
    o_cfg.resv_wb    = resv_wb_r;
    o_cfg.resv_c1    = resv_c1_r;
    o_cfg.resv_c2    = resv_c2_r;
    o_cfg.age_limit  = age_limit_r;
    o_cfg.timeout    = timeout_r;
    o_cfg.slice      = slice_r;
    o_cfg.hash0      = hash_r[0];
    o_cfg.hash1      = hash_r[1];
    o_cfg.hash2      = hash_r[2];
    o_cfg.scrub_rate = scrub_rate_r;
  end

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
  assign first_clear = wr_at(i_paddr, REG_ERR_FIRST, apb_wr) && i_pwdata[FIRST_VALID];
  assign ovf_clear = wr_at(
      i_paddr, REG_ERR_FIRST, apb_wr
  ) && (i_pwdata[FIRST_VALID] || i_pwdata[FIRST_OVF]);
  assign first_held = err_first_valid_r && !first_clear;
  assign first_take = first_r.valid && !first_held;

  // More events counted than the one detail taken, if any
  assign unrecorded = (total_r > TOTAL_W'(first_take));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_status_r      <= '0;
      err_first_valid_r <= 1'b0;
      err_first_ovf_r   <= 1'b0;
      err_first_kind_r  <= ERR_CORRECTED;
      err_addr_r        <= '0;
      err_info_r        <= '0;
      irq_r             <= 1'b0;
    end else begin
      if (wr_at(i_paddr, REG_ERR_STATUS, apb_wr)) begin
        err_status_r <= (err_status_r & ~i_pwdata[ERR_TYPES-1:0]) | type_seen;
      end else begin
        err_status_r <= err_status_r | type_seen;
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
  // below zero. Both sums are formed ahead of the late clear and take.
  logic [32:0] lost_sum;
  logic [31:0] lost_keep[2];
  logic [31:0] lost_new [2];

  assign lost_clear = wr_at(i_paddr, REG_ERR_LOST, apb_wr);
  assign lost_sum   = {1'b0, err_lost_r} + 33'(total_r);

  always_comb begin
    lost_keep[0] = lost_sum[32] ? '1 : lost_sum[31:0];
    lost_keep[1] = lost_sum[32] ? '1 : (lost_sum[31:0] == '0) ? '0 : lost_sum[31:0] - 1'b1;
    lost_new[0]  = 32'(total_r);
    lost_new[1]  = (total_r == '0) ? '0 : 32'(total_r - 1'b1);
    if (err_lost_r == '1) begin
      lost_keep[0] = '1;
      lost_keep[1] = '1;
    end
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

  // Saturating counters, cleared by any write. The clear selects last so
  // the APB decode stays off the adder.
  for (genvar t = 0; t < ERR_TYPES; t++) begin : g_count
    logic [32:0] sum;
    logic clear;

    assign sum   = {1'b0, err_count_r[t]} + 33'(type_cnt_r[t]);
    assign clear = cnt_sel && (cnt_idx == 3'(unsigned'(t))) && apb_wr;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        err_count_r[t] <= '0;
      end else if (clear) begin
        err_count_r[t] <= 32'(type_cnt_r[t]);
      end else begin
        err_count_r[t] <= sum[32] ? '1 : sum[31:0];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Recovery queue for uncorrectable entries found by the scrubber
  // ---------------------------------------------------------------------
  logic ueq_full;
  logic ueq_empty;
  logic ueq_pop;
  line_addr_t ueq_line;
  logic [$clog2(UEQ_DEPTH+1)-1:0] ueq_count;

  // A report that finds the queue full is dropped; the line is recovered
  // when a lookup next finds the entry.
  pvh_fifo #(
      .WIDTH(LINE_W),
      .DEPTH(UEQ_DEPTH)
  ) u_ueq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_scrub_ue_valid && !ueq_full),
      .i_data (i_scrub_ue_line),
      .o_full (ueq_full),
      .i_pop  (ueq_pop),
      .o_data (ueq_line),
      .o_empty(ueq_empty),
      .o_count(ueq_count)
  );

  // ---------------------------------------------------------------------
  // Maintenance engine and the request register
  // ---------------------------------------------------------------------
  logic  maint_go;
  logic  req_free;
  logic  load_rec;
  logic  load_maint;
  logic  req_fire;
  lidx_t cur_idx;
  logic  maint_at_end;

  assign maint_go = wr_at(i_paddr, REG_MAINT_CMD, apb_wr) && i_pwdata[MAINT_GO] && !maint_busy_r;
  // The request register loads only when empty, which keeps the intake's
  // ready off the recovery queue and the engine state.
  assign req_free = !req_valid_r;
  assign load_rec = req_free && !ueq_empty;
  assign load_maint = req_free && ueq_empty && maint_issue_r;
  assign ueq_pop = load_rec;
  assign req_fire = req_valid_r && i_req_ready;
  assign cur_idx = line_index(maint_cur_r);
  assign maint_at_end = !maint_range_r || (cur_idx == maint_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_op_r    <= 1'b0;
      maint_range_r <= 1'b0;
      maint_busy_r  <= 1'b0;
      maint_issue_r <= 1'b0;
      req_valid_r   <= 1'b0;
      outstanding_r <= '0;
    end else begin
      if (wr_at(i_paddr, REG_MAINT_CMD, apb_wr) && !maint_busy_r) begin
        maint_op_r    <= i_pwdata[0];
        maint_range_r <= i_pwdata[1];
      end

      if (maint_go) begin
        maint_busy_r  <= 1'b1;
        maint_issue_r <= !i_pwdata[1] || (line_index(maint_end_r) >= line_index(maint_addr_r));
      end else if (load_maint && maint_at_end) begin
        maint_issue_r <= 1'b0;
      end else if (maint_busy_r && !maint_issue_r && !req_valid_r && (outstanding_r == '0)) begin
        maint_busy_r <= 1'b0;
      end

      if (load_rec || load_maint) begin
        req_valid_r <= 1'b1;
      end else if (i_req_ready) begin
        req_valid_r <= 1'b0;
      end

      outstanding_r <= outstanding_r + OUT_W'(req_fire) - OUT_W'(i_op_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (maint_go) begin
      maint_cur_r  <= maint_addr_r;
      maint_last_r <= line_index(maint_end_r);
    end else if (load_maint) begin
      maint_cur_r <= {cur_idx + 1'b1, maint_cur_r[HASH_W-1:0]};
    end

    if (load_rec) begin
      req_r.op   <= OP_RECOVER;
      req_r.addr <= rebuild_line(o_cfg, line_index(ueq_line));
      req_r.tag  <= txn_t'(1);
    end else if (load_maint) begin
      req_r.op   <= maint_op_r ? OP_INVAL : OP_FLUSH;
      req_r.addr <= maint_range_r ? rebuild_line(o_cfg, cur_idx) : maint_cur_r;
      req_r.tag  <= txn_t'(0);
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // ---------------------------------------------------------------------
  // Scrubber: set, way and word, one pass every SCRUB_RATE cycles (at
  // least two), and only while no recovery is waiting
  // ---------------------------------------------------------------------
  logic scrub_valid_r;
  logic [15:0] scrub_timer_r;
  logic [SET_W-1:0] scrub_set_r;
  way_t scrub_way_r;
  logic scrub_word_r;
  logic scrub_fire;

  assign scrub_fire = scrub_valid_r && i_scrub_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_valid_r <= 1'b0;
      scrub_timer_r <= '0;
      scrub_set_r   <= '0;
      scrub_way_r   <= '0;
      scrub_word_r  <= 1'b0;
    end else if (scrub_fire) begin
      scrub_valid_r <= 1'b0;
      scrub_timer_r <= (scrub_rate_r > 16'd2) ? scrub_rate_r - 16'd2 : '0;
      scrub_word_r  <= !scrub_word_r;
      if (scrub_word_r) begin
        scrub_way_r <= scrub_way_r + 1'b1;
        if (scrub_way_r == way_t'(WAYS - 1)) begin
          scrub_set_r <= (scrub_set_r == SET_W'(SETS - 1)) ? '0 : scrub_set_r + 1'b1;
        end
      end
    end else if (!scrub_valid_r) begin
      if (scrub_timer_r != '0) begin
        scrub_timer_r <= scrub_timer_r - 1'b1;
      end else if (ctrl_enable_r && ctrl_scrub_r && ueq_empty) begin
        scrub_valid_r <= 1'b1;
      end
    end
  end

  assign o_scrub_valid = scrub_valid_r;
  assign o_scrub_set   = set_t'(scrub_set_r);
  assign o_scrub_way   = scrub_way_r;
  assign o_scrub_word  = scrub_word_r;

  // Decode bits that are not needed
  logic unused_bits;
  assign unused_bits = ^{cnt_off[APB_ADDR_W-1:5], cnt_off[1:0]};

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_scrub_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_scrub_valid && !i_scrub_ready |=> o_scrub_valid && $stable(
      o_scrub_set
  ) && $stable(
      o_scrub_way
  ) && $stable(
      o_scrub_word
  ));
  a_outstanding_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (outstanding_r <= OUT_W'(RAS_TRK_CAP)) && !(i_op_done && (outstanding_r == '0)));
  a_ueq_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ueq_count) <= UEQ_DEPTH);
  a_scrub_set_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(scrub_set_r) < SETS);
`endif

endmodule
