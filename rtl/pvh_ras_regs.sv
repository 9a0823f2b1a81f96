// Configuration registers of pvh_ras: control, directory carve-out, tracker
// reserves, slice hash, maintenance addresses, scrub rate and stashing.
// Writes are decoded from the APB address registered in the setup phase,
// and the boot sweep is started and its completion kept here.
module pvh_ras_regs
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = FULL_AGENTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write in the APB access phase
    input logic                  i_wr,
    input logic [APB_ADDR_W-1:0] i_addr,
    input logic [          31:0] i_wdata,

    // Register values
    output cfg_t       o_cfg,
    output line_addr_t o_maint_addr,
    output line_addr_t o_maint_end,

    // Boot sweep
    output logic o_sweep_start,
    input  logic i_sweep_done,
    output logic o_sweep_done
);

  localparam logic [3:0] RESV_WB_RESET = 4'd2;
  localparam logic [3:0] RESV_C1_RESET = 4'd1;
  localparam logic [3:0] RESV_C2_RESET = 4'd1;
  localparam logic [15:0] AGE_LIMIT_RESET = 16'd256;
  localparam logic [15:0] SCRUB_RATE_RESET = 16'd1024;
  // A build of up to 16 agents keeps the full build's 16 mask bits, and a
  // larger one a bit per agent. Bits of absent agents have no effect.
  localparam int unsigned STASH_MASK_BITS =
      (AGENTS > PRECISE_AGENTS_MAX) ? AGENTS : PRECISE_AGENTS_MAX;
  localparam agent_vec_t STASH_MASK_RESET = agent_mask(STASH_MASK_BITS);
  localparam int unsigned STASH_ENABLE = 0;
  localparam int unsigned ADDR_HI_W = LINE_W - 32;
  localparam int unsigned HASH_HI_W = LIDX_W - 32;
  localparam int unsigned BASE_HI_W = AXI_ADDR_W - 32;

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
  line_addr_t maint_addr_r;
  line_addr_t maint_end_r;
  logic [15:0] scrub_rate_r;
  logic stash_en_r;
  agent_vec_t stash_mask_r;

  logic sweep_go;

  assign sweep_go = wr_at(i_addr, REG_CTRL, i_wr) && i_wdata[CTRL_SWEEP];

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
      maint_addr_r  <= '0;
      maint_end_r   <= '0;
      scrub_rate_r  <= SCRUB_RATE_RESET;
      stash_en_r    <= 1'b0;
      stash_mask_r  <= STASH_MASK_RESET;
    end else begin
      sweep_start_r <= sweep_go;
      if (wr_at(i_addr, REG_CTRL, i_wr)) begin
        ctrl_enable_r <= i_wdata[CTRL_ENABLE];
        ctrl_scrub_r  <= i_wdata[CTRL_SCRUB];
      end
      if (wr_at(i_addr, REG_DIR_BASE_LO, i_wr)) begin
        dir_base_r[31:6] <= i_wdata[31:6];
      end
      if (wr_at(i_addr, REG_DIR_BASE_HI, i_wr)) begin
        dir_base_r[AXI_ADDR_W-1:32] <= i_wdata[BASE_HI_W-1:0];
      end
      if (wr_at(i_addr, REG_DIR_BLOCKS, i_wr)) begin
        dir_blocks_r <= i_wdata;
      end
      if (wr_at(i_addr, REG_RESERVE, i_wr)) begin
        resv_wb_r <= i_wdata[3:0];
        resv_c1_r <= i_wdata[11:8];
        resv_c2_r <= i_wdata[19:16];
      end
      if (wr_at(i_addr, REG_AGE_LIMIT, i_wr)) begin
        age_limit_r <= i_wdata[15:0];
      end
      if (wr_at(i_addr, REG_TIMEOUT, i_wr)) begin
        timeout_r <= i_wdata[15:0];
      end
      if (wr_at(i_addr, REG_SLICE, i_wr)) begin
        slice_r <= i_wdata[HASH_W-1:0];
      end
      if (wr_at(i_addr, REG_HASH0_LO, i_wr)) begin
        hash_r[0][31:0] <= i_wdata;
      end
      if (wr_at(i_addr, REG_HASH0_HI, i_wr)) begin
        hash_r[0][LIDX_W-1:32] <= i_wdata[HASH_HI_W-1:0];
      end
      if (wr_at(i_addr, REG_HASH1_LO, i_wr)) begin
        hash_r[1][31:0] <= i_wdata;
      end
      if (wr_at(i_addr, REG_HASH1_HI, i_wr)) begin
        hash_r[1][LIDX_W-1:32] <= i_wdata[HASH_HI_W-1:0];
      end
      if (wr_at(i_addr, REG_HASH2_LO, i_wr)) begin
        hash_r[2][31:0] <= i_wdata;
      end
      if (wr_at(i_addr, REG_HASH2_HI, i_wr)) begin
        hash_r[2][LIDX_W-1:32] <= i_wdata[HASH_HI_W-1:0];
      end
      if (wr_at(i_addr, REG_MAINT_ADDR_LO, i_wr)) begin
        maint_addr_r[31:0] <= i_wdata;
      end
      if (wr_at(i_addr, REG_MAINT_ADDR_HI, i_wr)) begin
        maint_addr_r[LINE_W-1:32] <= i_wdata[ADDR_HI_W-1:0];
      end
      if (wr_at(i_addr, REG_MAINT_END_LO, i_wr)) begin
        maint_end_r[31:0] <= i_wdata;
      end
      if (wr_at(i_addr, REG_MAINT_END_HI, i_wr)) begin
        maint_end_r[LINE_W-1:32] <= i_wdata[ADDR_HI_W-1:0];
      end
      if (wr_at(i_addr, REG_SCRUB_RATE, i_wr)) begin
        scrub_rate_r <= i_wdata[15:0];
      end
      if (wr_at(i_addr, REG_STASH_CTRL, i_wr)) begin
        stash_en_r <= i_wdata[STASH_ENABLE];
      end
      if (wr_at(i_addr, REG_STASH_MASK, i_wr)) begin
        stash_mask_r[31:0] <= i_wdata & STASH_MASK_RESET[31:0];
      end
      if (wr_at(i_addr, REG_STASH_MASK_HI, i_wr)) begin
        stash_mask_r[63:32] <= i_wdata & STASH_MASK_RESET[63:32];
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

  assign o_sweep_done = sweep_done_r;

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
    o_cfg.stash_en   = stash_en_r;
    o_cfg.stash_mask = stash_mask_r;
  end

  assign o_maint_addr = maint_addr_r;
  assign o_maint_end  = maint_end_r;

`ifndef SYNTHESIS
  a_sweep_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sweep_start |=> !o_sweep_start);
`endif

endmodule
