// Directory memory side of the home. The fill side fetches, checks and
// corrects directory blocks for cache misses. The write side holds the block
// buffer that dirty victims and posted entry writes share, and runs the boot
// sweep. A fill waits while the write side still holds a write to its block,
// so the memory master orders the read behind that write.
module pvh_dmem
  import pvh_pkg::*;
#(
    parameter int unsigned AGENTS = FULL_AGENTS,
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SETS = FULL_SETS
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Directory cache side
    input  logic      i_fill_req_valid,
    input  fill_req_t i_fill_req,
    output logic      o_vcrd_avail,
    input  logic      i_vcrd_take,
    input  blk_t      i_vcrd_blk,
    output logic      o_vcrd_free,
    input  logic      i_victim_valid,
    output logic      o_victim_ready,
    input  victim_t   i_victim,
    output logic      o_fill_valid,
    input  logic      i_fill_ready,
    output fill_t     o_fill,
    input  logic      i_probe_valid,
    input  blk_t      i_probe_blk,
    output logic      o_probe_hit,
    input  logic      i_post_valid,
    input  post_t     i_post,

    // Boot sweep
    input  logic i_sweep_start,
    output logic o_sweep_busy,
    output logic o_sweep_done,

    // Memory master: block reads
    output logic            o_rd_valid,
    input  logic            i_rd_ready,
    output axi_addr_t       o_rd_addr,
    output logic      [5:0] o_rd_idx,
    input  logic            i_rdata_valid,
    input  rd_beat_t        i_rdata,

    // Memory master: block writes, strobed per byte
    output logic                          o_wr_valid,
    input  logic                          i_wr_ready,
    output axi_addr_t                     o_wr_addr,
    output logic       [             5:0] o_wr_idx,
    output logic       [BEATS*STRB_W-1:0] o_wr_strb,
    output dir_block_t                    o_wr_data,
    input  logic                          i_wr_done_valid,
    input  logic       [             5:0] i_wr_done_idx,

    output err_evt_t o_err,

    output err_cnt_t o_err_cnt
);

  localparam int unsigned VICTIMS = 8;

  blk_t chk_blk;
  logic chk_busy;
  logic release_evt;

  pvh_dmem_fill #(
      .AGENTS  (AGENTS),
      .TRACKERS(TRACKERS),
      .SETS    (SETS)
  ) u_fill (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_fill_req_valid(i_fill_req_valid),
      .i_fill_req      (i_fill_req),
      .o_fill_valid    (o_fill_valid),
      .i_fill_ready    (i_fill_ready),
      .o_fill          (o_fill),
      .o_chk_blk       (chk_blk),
      .i_chk_busy      (chk_busy),
      .i_release       (release_evt),
      .o_rd_valid      (o_rd_valid),
      .i_rd_ready      (i_rd_ready),
      .o_rd_addr       (o_rd_addr),
      .o_rd_idx        (o_rd_idx),
      .i_rdata_valid   (i_rdata_valid),
      .i_rdata         (i_rdata),
      .o_err           (o_err),
      .o_err_cnt       (o_err_cnt)
  );

  pvh_dmem_wr #(
      .VICTIMS(VICTIMS)
  ) u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .o_vcrd_avail   (o_vcrd_avail),
      .i_vcrd_take    (i_vcrd_take),
      .i_vcrd_blk     (i_vcrd_blk),
      .o_vcrd_free    (o_vcrd_free),
      .i_victim_valid (i_victim_valid),
      .o_victim_ready (o_victim_ready),
      .i_victim       (i_victim),
      .i_probe_valid  (i_probe_valid),
      .i_probe_blk    (i_probe_blk),
      .o_probe_hit    (o_probe_hit),
      .i_post_valid   (i_post_valid),
      .i_post         (i_post),
      .i_sweep_start  (i_sweep_start),
      .o_sweep_busy   (o_sweep_busy),
      .o_sweep_done   (o_sweep_done),
      .i_chk_blk      (chk_blk),
      .o_chk_busy     (chk_busy),
      .o_release      (release_evt),
      .o_wr_valid     (o_wr_valid),
      .i_wr_ready     (i_wr_ready),
      .o_wr_addr      (o_wr_addr),
      .o_wr_idx       (o_wr_idx),
      .o_wr_strb      (o_wr_strb),
      .o_wr_data      (o_wr_data),
      .i_wr_done_valid(i_wr_done_valid),
      .i_wr_done_idx  (i_wr_done_idx)
  );

endmodule
