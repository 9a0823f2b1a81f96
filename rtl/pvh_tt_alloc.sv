// Tracker allocation. Free tracker ids wait in a FIFO behind one registered
// head id, which the intake's pick takes. In the next cycle the allocation
// register writes the request into the tracker's line and request registers,
// its line is compared with every tracker that is the tail of its line's
// chain, and the address is checked against this slice and the directory
// range.
module pvh_tt_alloc
  import pvh_pkg::*;
  import pvh_tt_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Pick, then the allocation register a cycle later
    input  logic     i_pick,
    output logic     o_head_valid,
    output trk_t     o_head,
    input  logic     i_alloc_valid,
    input  trk_req_t i_alloc,
    input  trk_t     i_alloc_tracker,

    // Completion returns the id
    input logic                i_comp_fire,
    input trk_t                i_comp_id,
    input logic [TRACKERS-1:0] i_comp_grant,

    // Chain state of every tracker
    input logic [TRACKERS-1:0] i_valid_v,
    input logic [TRACKERS-1:0] i_tail_v,

    // Request copy
    output line_addr_t [TRACKERS-1:0] o_line,
    output trk_info_t  [TRACKERS-1:0] o_info,
    output logic       [TRACKERS-1:0] o_bad_v,

    // Compare and check of the allocation register
    output logic [TRACKERS-1:0] o_new_mask,
    output logic                o_new_bad,
    output logic [TRACKERS-1:0] o_cam_hit,
    output logic                o_link,
    output trk_t                o_link_id,

    output logic [$clog2(TRACKERS+1)-1:0] o_free_count
);

  localparam int unsigned ID_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam int unsigned FL_CNT_W = $clog2(TRACKERS + 1);
  localparam int unsigned BASE_LO_W = 21;  // DIR_BASE[26:6]

  typedef logic [ID_W-1:0] id_t;

  function automatic id_t next_id(id_t ptr);
    return (ptr == id_t'(TRACKERS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------
  id_t fl_mem_r[TRACKERS];
  id_t fl_rd_r;
  id_t fl_wr_r;
  logic [FL_CNT_W-1:0] fl_cnt_r;
  logic head_valid_r;
  id_t head_r;
  id_t comp_id;
  logic fl_refill;
  logic fl_pop;
  logic fl_push;

  assign comp_id = i_comp_id[ID_W-1:0];
  assign fl_refill = !head_valid_r || i_pick;
  assign fl_pop = fl_refill && (fl_cnt_r != '0);
  assign fl_push = i_comp_fire && !(fl_refill && (fl_cnt_r == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        fl_mem_r[i] <= id_t'(i + 1);
      end
      fl_rd_r <= '0;
      fl_wr_r <= id_t'(TRACKERS - 1);
      fl_cnt_r <= FL_CNT_W'(TRACKERS - 1);
      head_valid_r <= 1'b1;
      head_r <= '0;
    end else begin
      if (fl_push) begin
        fl_mem_r[fl_wr_r] <= comp_id;
        fl_wr_r <= next_id(fl_wr_r);
      end
      if (fl_pop) begin
        fl_rd_r <= next_id(fl_rd_r);
      end
      fl_cnt_r <= fl_cnt_r + FL_CNT_W'(fl_push) - FL_CNT_W'(fl_pop);
      if (fl_refill) begin
        if (fl_cnt_r != '0) begin
          head_valid_r <= 1'b1;
          head_r <= fl_mem_r[fl_rd_r];
        end else begin
          head_valid_r <= i_comp_fire;
          head_r <= comp_id;
        end
      end
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head = trk_t'(head_r);
  assign o_free_count = fl_cnt_r + FL_CNT_W'(head_valid_r);

  // ---------------------------------------------------------------------
  // Request copy. The lines stay in registers because every one of them is
  // compared at once, and the other fields are read by several ports in the
  // same cycle.
  // ---------------------------------------------------------------------
  line_addr_t [TRACKERS-1:0] line_r;
  trk_info_t  [TRACKERS-1:0] info_r;
  logic       [TRACKERS-1:0] bad_r;

  id_t                       new_id;

  assign new_id = i_alloc_tracker[ID_W-1:0];

  always_comb begin
    o_new_mask = '0;
    o_new_mask[new_id] = i_alloc_valid;
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (o_new_mask[t]) begin
        line_r[t] <= i_alloc.addr;
        info_r[t] <= '{
            op: i_alloc.op,
            src: i_alloc.src,
            txn: i_alloc.txn,
            amo: i_alloc.amo,
            dword: i_alloc.dword,
            pool: i_alloc.pool,
            hint: i_alloc.hint
        };
      end
    end
  end

  assign o_line = line_r;
  assign o_info = info_r;

  // ---------------------------------------------------------------------
  // Bad address, judged from the allocation register and registered copies
  // of the configuration, which software changes only while idle. The end
  // of the carve-out is added in two halves over two cycles.
  // ---------------------------------------------------------------------
  logic [LIDX_W-1:0] hash0_r;
  logic [LIDX_W-1:0] hash1_r;
  logic [LIDX_W-1:0] hash2_r;
  logic [HASH_W-1:0] slice_r;
  axi_addr_t dir_base_r;
  logic [31:0] dir_blocks_r;
  logic [BASE_LO_W:0] end_lo_r;
  logic [AXI_ADDR_W-BASE_LO_W-6-1:0] base_hi_r;
  logic [31-BASE_LO_W:0] blocks_hi_r;
  logic [AXI_ADDR_W:0] dir_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hash0_r <= '0;
      hash1_r <= '0;
      hash2_r <= '0;
      slice_r <= '0;
      dir_base_r <= '0;
      dir_blocks_r <= '0;
      end_lo_r <= '0;
      base_hi_r <= '0;
      blocks_hi_r <= '0;
      dir_end_r <= '0;
    end else begin
      hash0_r <= i_cfg.hash0;
      hash1_r <= i_cfg.hash1;
      hash2_r <= i_cfg.hash2;
      slice_r <= i_cfg.slice;
      dir_base_r <= i_cfg.dir_base;
      dir_blocks_r <= i_cfg.dir_blocks;
      end_lo_r <= {1'b0, dir_base_r[6+:BASE_LO_W]} + {1'b0, dir_blocks_r[BASE_LO_W-1:0]};
      base_hi_r <= dir_base_r[AXI_ADDR_W-1:6+BASE_LO_W];
      blocks_hi_r <= dir_blocks_r[31:BASE_LO_W];
      dir_end_r <= {
        (AXI_ADDR_W - BASE_LO_W - 5)'(base_hi_r) + (AXI_ADDR_W - BASE_LO_W - 5)'(blocks_hi_r) +
            (AXI_ADDR_W - BASE_LO_W - 5)'(end_lo_r[BASE_LO_W]),
        end_lo_r[BASE_LO_W-1:0],
        dir_base_r[5:0]
      };
    end
  end

  lidx_t new_lidx;
  axi_addr_t new_mem;
  logic [HASH_W-1:0] new_hash;
  logic new_hash_ok;
  logic new_range_ok;
  logic new_carve;

  assign new_lidx = line_index(i_alloc.addr);
  assign new_mem = line_byte_addr(i_alloc.addr);
  assign new_hash = slice_r ^ {^(new_lidx & hash2_r), ^(new_lidx & hash1_r), ^(new_lidx & hash0_r)};
  assign new_hash_ok = (i_alloc.addr[HASH_W-1:0] == new_hash);
  assign new_range_ok = (block_index(i_alloc.addr) < BLK_W'(dir_blocks_r));
  assign new_carve = (new_mem >= dir_base_r) && ({1'b0, new_mem} < dir_end_r);
  assign o_new_bad = !new_hash_ok || !new_range_ok || new_carve;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_r <= '0;
    end else if (i_alloc_valid) begin
      bad_r[new_id] <= o_new_bad;
    end
  end

  assign o_bad_v = bad_r;

  // ---------------------------------------------------------------------
  // Line compare. The tracker allocated in the cycle before is already a
  // tail here, so same-line allocations chain in order. A tail that
  // completes in this cycle leaves nothing to wait for, so the new tracker
  // stays at the head and its lookup goes on. A tracker with a bad address
  // is never a tail.
  // ---------------------------------------------------------------------
  id_t link_id;

  always_comb begin
    link_id = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      o_cam_hit[t] = i_alloc_valid && i_valid_v[t] && i_tail_v[t] && (line_r[t] == i_alloc.addr);
      if (o_cam_hit[t]) begin
        link_id = link_id | id_t'(t);
      end
    end
  end

  assign o_link = ((o_cam_hit & ~i_comp_grant) != '0);
  assign o_link_id = trk_t'(link_id);

  // Fields and id bits that the checks do not use
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg, i_alloc.qos, i_comp_id, i_alloc_tracker};

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  a_alloc_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick |-> head_valid_r);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !i_valid_v[new_id]);
  a_pick_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick |=> i_alloc_valid && (new_id == $past(
      head_r
  )));
  a_bad_never_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_tail_v & bad_r & i_valid_v) == '0);
  a_one_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_cam_hit));
  a_free_list_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fl_cnt_r <= FL_CNT_W'(TRACKERS));
`endif

endmodule
