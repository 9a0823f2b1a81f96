// Directory-cache fill path. Dirty victims queue here when their miss leaves
// D3, and the reader copies both words of the oldest one out of its bank in
// free bank cycles and hands the block to pvh_dmem, which ends the eviction.
// A fetched block waits in the fill buffer until its way is no longer being
// evicted, is written one word at a time and is then installed. The buffer
// holds two blocks in arrival order, so a block that arrives while another
// is written does not wait in pvh_dmem.
module pvh_dcache_fill
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SETS = FULL_SETS,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned ADDR_W = SET_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dirty victims from D3
    input  logic             i_vq_push,
    input  logic [SET_W-1:0] i_vq_set,
    input  way_t             i_vq_way,
    input  blk_t             i_vq_blk,
    output logic             o_vq_space,

    // Victim reads
    output logic                   o_vrd_valid,
    output way_t                   o_vrd_way,
    output logic      [ADDR_W-1:0] o_vrd_addr,
    input  logic                   i_vrd_grant,
    input  dir_word_t              i_vrd_data,

    // Victims to pvh_dmem
    output logic    o_victim_valid,
    input  logic    i_victim_ready,
    output victim_t o_victim,

    // Eviction finished
    output logic             o_evict_done,
    output logic [SET_W-1:0] o_evict_set,
    output way_t             o_evict_way,

    // Fetched blocks
    input  logic              i_fill_valid,
    output logic              o_fill_ready,
    input  fill_t             i_fill,
    output logic  [SET_W-1:0] o_fill_set,
    output way_t              o_fill_way,
    input  logic              i_fill_blocked,

    // Fill writes
    output logic                   o_fwr_valid,
    output way_t                   o_fwr_way,
    output logic      [ADDR_W-1:0] o_fwr_addr,
    output dir_word_t              o_fwr_data,
    input  logic                   i_fwr_grant,

    // Install, the cycle after the last word write
    output logic             o_inst_valid,
    output logic [SET_W-1:0] o_inst_set,
    output way_t             o_inst_way,
    output logic             o_inst_dirty
);

  // One entry per victim-buffer credit of pvh_dmem
  localparam int unsigned VQ_DEPTH = 8;
  localparam int unsigned VQ_PTR_W = $clog2(VQ_DEPTH);

  // Victim queue
  logic [VQ_DEPTH-1:0] vq_valid_r;
  logic [VQ_DEPTH-1:0][SET_W-1:0] vq_set_r;
  way_t [VQ_DEPTH-1:0] vq_way_r;
  blk_t [VQ_DEPTH-1:0] vq_blk_r;
  logic [VQ_PTR_W-1:0] wr_ptr_r;
  logic [VQ_PTR_W-1:0] head_ptr_r;
  logic [VQ_PTR_W-1:0] rd_ptr_r;
  logic [VQ_PTR_W:0] vq_count_r;

  // Reader and output block
  logic rd_step_r;
  logic cap_lo_r;
  logic cap_hi_r;
  logic out_valid_r;
  blk_t out_blk_r;
  dir_block_t out_data_r;
  logic out_free;
  logic handoff;

  // Fill buffer: the head block is written, the other waits behind it
  logic [1:0] fb_valid_r;
  logic fb_head_r;
  logic fb_tail_r;
  logic fb_step_r;
  logic [1:0][SET_W-1:0] fb_set_r;
  way_t [1:0] fb_way_r;
  logic [1:0] fb_dirty_r;
  dir_block_t [1:0] fb_data_r;
  logic fb_take;
  logic fb_last;
  logic inst_valid_r;
  logic [SET_W-1:0] inst_set_r;
  way_t inst_way_r;
  logic inst_dirty_r;

  // Victim queue. The space flag comes from a count register, because it
  // gates the D3 allocation decision.
  assign o_vq_space = (vq_count_r != (VQ_PTR_W + 1)'(VQ_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vq_valid_r <= '0;
      vq_count_r <= '0;
      wr_ptr_r   <= '0;
      head_ptr_r <= '0;
    end else begin
      vq_count_r <= vq_count_r + (VQ_PTR_W + 1)'(i_vq_push) - (VQ_PTR_W + 1)'(handoff);
      if (i_vq_push) begin
        vq_valid_r[wr_ptr_r] <= 1'b1;
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (handoff) begin
        vq_valid_r[head_ptr_r] <= 1'b0;
        head_ptr_r <= head_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_vq_push) begin
      vq_set_r[wr_ptr_r] <= i_vq_set;
      vq_way_r[wr_ptr_r] <= i_vq_way;
      vq_blk_r[wr_ptr_r] <= i_vq_blk;
    end
  end

  // Reader. The next victim's first word may be read in the cycle the
  // output block is taken, because it lands one cycle later.
  assign handoff = out_valid_r && i_victim_ready;
  assign out_free = !cap_hi_r && (!out_valid_r || handoff);

  assign o_vrd_valid = rd_step_r || (vq_valid_r[rd_ptr_r] && out_free);
  assign o_vrd_way = vq_way_r[rd_ptr_r];
  assign o_vrd_addr = {vq_set_r[rd_ptr_r], rd_step_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r    <= '0;
      rd_step_r   <= 1'b0;
      cap_lo_r    <= 1'b0;
      cap_hi_r    <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      cap_lo_r <= o_vrd_valid && i_vrd_grant && !rd_step_r;
      cap_hi_r <= o_vrd_valid && i_vrd_grant && rd_step_r;
      if (o_vrd_valid && i_vrd_grant) begin
        rd_step_r <= !rd_step_r;
        if (rd_step_r) begin
          rd_ptr_r <= rd_ptr_r + 1'b1;
        end
      end
      if (cap_hi_r) begin
        out_valid_r <= 1'b1;
      end else if (handoff) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_vrd_valid && i_vrd_grant && !rd_step_r) begin
      out_blk_r <= vq_blk_r[rd_ptr_r];
    end
    if (cap_lo_r) begin
      out_data_r[0+:DWORD_W] <= i_vrd_data;
    end
    if (cap_hi_r) begin
      out_data_r[DWORD_W+:DWORD_W] <= i_vrd_data;
    end
  end

  assign o_victim_valid = out_valid_r;
  assign o_victim.blk = out_blk_r;
  assign o_victim.data = out_data_r;

  assign o_evict_done = handoff;
  assign o_evict_set = vq_set_r[head_ptr_r];
  assign o_evict_way = vq_way_r[head_ptr_r];

  // Fill buffer. Only the valid flags and the pointers follow the bank's
  // grant, and a block's registers load from the input alone, which keeps
  // the grant off the wide enables.
  assign o_fill_ready = !fb_valid_r[fb_tail_r];
  assign fb_take = i_fill_valid && o_fill_ready;
  assign fb_last = o_fwr_valid && i_fwr_grant && fb_step_r;
  assign o_fill_set = fb_set_r[fb_head_r];
  assign o_fill_way = fb_way_r[fb_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fb_valid_r <= '0;
      fb_head_r  <= 1'b0;
      fb_tail_r  <= 1'b0;
      fb_step_r  <= 1'b0;
    end else begin
      if (fb_take) begin
        fb_valid_r[fb_tail_r] <= 1'b1;
        fb_tail_r <= !fb_tail_r;
      end
      if (fb_last) begin
        fb_valid_r[fb_head_r] <= 1'b0;
        fb_head_r <= !fb_head_r;
      end
      if (o_fwr_valid && i_fwr_grant) begin
        fb_step_r <= !fb_step_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fb_take) begin
      fb_set_r[fb_tail_r]   <= i_fill.set[SET_W-1:0];
      fb_way_r[fb_tail_r]   <= i_fill.way;
      fb_dirty_r[fb_tail_r] <= i_fill.dirty;
      fb_data_r[fb_tail_r]  <= i_fill.data;
    end
  end

  assign o_fwr_valid = fb_valid_r[fb_head_r] && !i_fill_blocked;
  assign o_fwr_way = fb_way_r[fb_head_r];
  assign o_fwr_addr = {fb_set_r[fb_head_r], fb_step_r};
  assign o_fwr_data = fb_step_r ? fb_data_r[fb_head_r][DWORD_W+:DWORD_W] :
      fb_data_r[fb_head_r][0+:DWORD_W];

  // The install reaches every way's state flops, so it leaves a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inst_valid_r <= 1'b0;
    end else begin
      inst_valid_r <= fb_last;
    end
  end

  always_ff @(posedge i_clk) begin
    inst_set_r   <= fb_set_r[fb_head_r];
    inst_way_r   <= fb_way_r[fb_head_r];
    inst_dirty_r <= fb_dirty_r[fb_head_r];
  end

  assign o_inst_valid = inst_valid_r;
  assign o_inst_set   = inst_set_r;
  assign o_inst_way   = inst_way_r;
  assign o_inst_dirty = inst_dirty_r;

  // Assertions
`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vq_push |-> o_vq_space);
  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vq_space == !vq_valid_r[wr_ptr_r]);
  a_read_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_vrd_valid && !rd_step_r) |->
      (rd_ptr_r == head_ptr_r) || (handoff && (rd_ptr_r == head_ptr_r + 1'b1)));
  a_output_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> vq_valid_r[head_ptr_r]);
  a_victim_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_victim_valid && !i_victim_ready) |=> o_victim_valid && $stable(
      o_victim
  ));
  a_fill_buffer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fb_valid_r[!fb_head_r] |-> fb_valid_r[fb_head_r]);
  a_fill_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> (32'(i_fill.set) < SETS) && (32'(i_fill.trk) < TRACKERS));
`endif

endmodule
