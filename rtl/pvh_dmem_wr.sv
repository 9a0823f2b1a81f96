// Write side of the directory memory: an 8-block buffer handed out as
// credits, shared by dirty victims and posted entry writes, and the boot
// sweep, all leaving through one write register. A posted entry write merges
// into the entry that already holds its block (a victim, taken or arrived,
// or earlier posts) or takes a free entry. The fill side asks whether a write
// to a block is still held here.
module pvh_dmem_wr
  import pvh_pkg::*;
#(
    parameter int unsigned VICTIMS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Directory cache side
    output logic    o_vcrd_avail,
    input  logic    i_vcrd_take,
    input  blk_t    i_vcrd_blk,
    output logic    o_vcrd_free,
    input  logic    i_victim_valid,
    output logic    o_victim_ready,
    input  victim_t i_victim,
    input  logic    i_probe_valid,
    input  blk_t    i_probe_blk,
    output logic    o_probe_hit,
    input  logic    i_post_valid,
    input  post_t   i_post,

    // Boot sweep
    input  logic i_sweep_start,
    output logic o_sweep_busy,
    output logic o_sweep_done,

    // Fill side: block check and progress
    input  blk_t i_chk_blk,
    output logic o_chk_busy,
    output logic o_release,

    // Memory master: block writes, strobed per byte
    output logic                          o_wr_valid,
    input  logic                          i_wr_ready,
    output axi_addr_t                     o_wr_addr,
    output logic       [             5:0] o_wr_idx,
    output logic       [BEATS*STRB_W-1:0] o_wr_strb,
    output dir_block_t                    o_wr_data,
    input  logic                          i_wr_done_valid,
    input  logic       [             5:0] i_wr_done_idx
);

  localparam int unsigned VIC_W = $clog2(VICTIMS);
  localparam int unsigned WR_IDS = 64;
  localparam int unsigned ENTRIES = ENTRIES_PER_WORD * WORDS_PER_BLOCK;
  localparam int unsigned BLOCK_BYTES = BEATS * STRB_W;
  localparam int unsigned ENTRY_BYTES = ENTRY_CW_W / 8;

  typedef logic [VIC_W-1:0] vic_idx_t;
  typedef logic [VICTIMS-1:0] vic_vec_t;
  typedef logic [ENTRIES-1:0] ent_vec_t;
  typedef dir_cw_t [ENTRIES-1:0] block_cw_t;

  typedef enum logic [1:0] {
    BUF_FREE  = 2'd0,
    BUF_RESV  = 2'd1,  // victim credit taken, data not yet here
    BUF_FULL  = 2'd2,  // victim data or posted entries in
    BUF_ISSUE = 2'd3   // copied to the write register, not yet accepted
  } buf_state_e;

  typedef enum logic {
    SRC_SWEEP  = 1'b0,
    SRC_BUFFER = 1'b1
  } wr_src_e;

  // Swept entry: I, encoded
  logic [ENTRY_CHK_W-1:0] idle_check;
  dir_cw_t idle_cw;
  dir_block_t idle_block;

  pvh_secded_enc #(
      .DATA_W(ENTRY_W),
      .CHK_W (ENTRY_CHK_W)
  ) u_enc_idle (
      .i_data (ENTRY_W'(0)),
      .o_check(idle_check)
  );

  assign idle_cw    = '{check_n: ~idle_check, entry: '0};
  assign idle_block = {ENTRIES{idle_cw}};

  // ---------------------------------------------------------------------
  // Buffer state
  // ---------------------------------------------------------------------
  buf_state_e buf_state_r[VICTIMS];
  blk_t buf_blk_r[VICTIMS];
  axi_addr_t buf_addr_r[VICTIMS];
  ent_vec_t buf_mask_r[VICTIMS];
  block_cw_t buf_data_r[VICTIMS];
  vic_vec_t buf_new_r;
  vic_vec_t buf_new2_r;
  vic_vec_t buf_free;
  vic_vec_t buf_resv;
  vic_vec_t buf_open;
  vic_vec_t buf_used;

  logic wr_valid_r;
  wr_src_e wr_src_r;
  vic_idx_t wr_slot_r;
  blk_t wr_blk_r;
  logic wr_fire;
  logic wr_done_r;
  vic_idx_t wr_done_slot_r;
  logic buf_load;
  vic_vec_t load_grant;
  vic_idx_t load_sel;

  for (genvar v = 0; v < VICTIMS; v++) begin : g_buf_vec
    assign buf_free[v] = (buf_state_r[v] == BUF_FREE);
    assign buf_resv[v] = (buf_state_r[v] == BUF_RESV);
    assign buf_open[v] = (buf_state_r[v] == BUF_RESV) || (buf_state_r[v] == BUF_FULL);
    assign buf_used[v] = !buf_free[v];
  end

  // ---------------------------------------------------------------------
  // Block check for the fill side
  // ---------------------------------------------------------------------
  vic_vec_t chk_hit;

  for (genvar v = 0; v < VICTIMS; v++) begin : g_chk
    assign chk_hit[v] = buf_used[v] && (buf_blk_r[v] == i_chk_blk);
  end

  assign o_chk_busy = (chk_hit != '0) || (wr_valid_r && (wr_blk_r == i_chk_blk));

  // A held fill may go once a write has been accepted
  assign o_release  = wr_done_r;

  // ---------------------------------------------------------------------
  // Credits and victims
  // ---------------------------------------------------------------------
  vic_idx_t free_slot;
  vic_idx_t transit_head;
  logic transit_empty;
  logic transit_full;
  logic [VIC_W:0] transit_count;
  logic victim_fire;
  logic vcrd_free_r;

  assign free_slot = vic_idx_t'(lowest_index(PICK_W'(buf_free)));

  // Victims arrive in the order their credits were taken
  pvh_fifo #(
      .WIDTH(VIC_W),
      .DEPTH(VICTIMS)
  ) u_transit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_vcrd_take),
      .i_data (free_slot),
      .o_full (transit_full),
      .i_pop  (victim_fire),
      .o_data (transit_head),
      .o_empty(transit_empty),
      .o_count(transit_count)
  );

  assign o_vcrd_avail   = (buf_free != '0);
  assign o_victim_ready = !transit_empty;
  assign victim_fire    = i_victim_valid && !transit_empty;
  assign o_vcrd_free    = vcrd_free_r;

  // ---------------------------------------------------------------------
  // Posted entry writes
  // ---------------------------------------------------------------------
  vic_vec_t probe_match;
  vic_vec_t probe_hit_r;
  vic_vec_t load_block;
  logic pd_valid_r;
  vic_vec_t pd_target_r;
  logic [ENT_IDX_W-1:0] pd_index_r;
  dir_cw_t pd_cw_r;
  logic post_merge;
  logic post_new;
  ent_vec_t post_bit;

  // The probe names the block of a pass in D2, which posts in D3 at the
  // earliest. The matching entry is kept out of the write register for both
  // cycles, so a merge always finds it still open.
  for (genvar v = 0; v < VICTIMS; v++) begin : g_probe
    assign probe_match[v] = i_probe_valid && buf_open[v] && (buf_blk_r[v] == i_probe_blk);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_hit_r <= '0;
    end else begin
      probe_hit_r <= probe_match & ~(load_grant &{VICTIMS{buf_load}});
    end
  end

  assign o_probe_hit = (probe_hit_r != '0);
  assign load_block  = probe_hit_r | (pd_target_r & {VICTIMS{pd_valid_r}});
  assign post_merge  = i_post_valid && (probe_hit_r != '0);
  assign post_new    = i_post_valid && (probe_hit_r == '0);
  assign post_bit    = ent_vec_t'(1) << i_post.index;

  // ---------------------------------------------------------------------
  // Buffer entries
  // ---------------------------------------------------------------------
  logic [VICTIMS-1:0] arb_req;
  logic arb_valid;
  logic new_valid_r;
  vic_idx_t new_slot_r;
  blk_t new_blk_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned v = 0; v < VICTIMS; v++) begin
      if (!i_rst_n) begin
        buf_state_r[v] <= BUF_FREE;
        buf_mask_r[v]  <= '0;
      end else begin
        case (buf_state_r[v])
          BUF_FREE: begin
            if (i_vcrd_take && (free_slot == vic_idx_t'(v))) begin
              buf_state_r[v] <= BUF_RESV;
              buf_mask_r[v]  <= '0;
            end else if (post_new && (free_slot == vic_idx_t'(v))) begin
              buf_state_r[v] <= BUF_FULL;
              buf_mask_r[v]  <= post_bit;
            end
          end
          BUF_RESV: begin
            if (victim_fire && (transit_head == vic_idx_t'(v))) begin
              buf_state_r[v] <= BUF_FULL;
              buf_mask_r[v]  <= '1;
            end else if (post_merge && probe_hit_r[v]) begin
              buf_mask_r[v] <= buf_mask_r[v] | post_bit;
            end
          end
          BUF_FULL: begin
            if (buf_load && load_grant[v]) begin
              buf_state_r[v] <= BUF_ISSUE;
            end
            if (post_merge && probe_hit_r[v]) begin
              buf_mask_r[v] <= buf_mask_r[v] | post_bit;
            end
          end
          BUF_ISSUE: begin
            if (wr_done_r && (wr_done_slot_r == vic_idx_t'(v))) begin
              buf_state_r[v] <= BUF_FREE;
            end
          end
          default: buf_state_r[v] <= BUF_FREE;
        endcase
      end
    end
  end

  // The posted entry lands one cycle after its decision, which keeps the
  // entry encoder and the protocol engine off the buffer's write enables.
  // Its mask bit is set at once, so a victim arriving later skips it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pd_valid_r <= 1'b0;
    end else begin
      pd_valid_r <= i_post_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    pd_target_r <= (probe_hit_r != '0) ? probe_hit_r : vic_vec_t'(1) << free_slot;
    pd_index_r  <= i_post.index;
    pd_cw_r     <= i_post.cw;
  end

  // Merged entries override the victim's readout
  always_ff @(posedge i_clk) begin
    for (int unsigned v = 0; v < VICTIMS; v++) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (pd_valid_r && pd_target_r[v] && (pd_index_r == ENT_IDX_W'(e))) begin
          buf_data_r[v][e] <= pd_cw_r;
        end else if (victim_fire && (transit_head == vic_idx_t'(v)) && !buf_mask_r[v][e]) begin
          buf_data_r[v][e] <= i_victim.data[e*ENTRY_CW_W+:ENTRY_CW_W];
        end
      end
    end
  end

  // The block is known from the credit on. Its byte address is ready three
  // cycles after the entry opens, and the entry waits for it.
  logic addr_load_r;
  vic_idx_t addr_slot_r;
  axi_addr_t new_addr;

  pvh_dmem_addr u_addr (
      .i_clk (i_clk),
      .i_base(i_cfg.dir_base),
      .i_load(new_valid_r),
      .i_blk (new_blk_r),
      .o_addr(new_addr)
  );

  always_ff @(posedge i_clk) begin
    if (i_vcrd_take) begin
      buf_blk_r[free_slot] <= i_vcrd_blk;
    end else if (post_new) begin
      buf_blk_r[free_slot] <= i_post.blk;
    end
    if (addr_load_r) begin
      buf_addr_r[addr_slot_r] <= new_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_valid_r <= 1'b0;
      addr_load_r <= 1'b0;
      buf_new_r   <= '0;
      buf_new2_r  <= '0;
    end else begin
      new_valid_r <= i_vcrd_take || post_new;
      addr_load_r <= new_valid_r;
      buf_new_r   <= '0;
      if (i_vcrd_take || post_new) begin
        buf_new_r[free_slot] <= 1'b1;
      end
      buf_new2_r <= buf_new_r;
    end
  end

  always_ff @(posedge i_clk) begin
    new_slot_r  <= free_slot;
    new_blk_r   <= i_vcrd_take ? i_vcrd_blk : i_post.blk;
    addr_slot_r <= new_slot_r;
  end

  // An accepted write frees its entry one cycle later, which keeps AWREADY
  // out of the entry state
  always_ff @(posedge i_clk) begin
    wr_done_slot_r <= wr_slot_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_done_r   <= 1'b0;
      vcrd_free_r <= 1'b0;
    end else begin
      wr_done_r   <= wr_fire && (wr_src_r == SRC_BUFFER);
      vcrd_free_r <= wr_done_r;
    end
  end

  for (genvar v = 0; v < VICTIMS; v++) begin : g_arb_req
    assign arb_req[v] = (buf_state_r[v] == BUF_FULL) && !buf_new_r[v] && !buf_new2_r[v] &&
        !load_block[v];
  end

  pvh_arb_rr #(
      .N(VICTIMS)
  ) u_load_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (arb_req),
      .i_advance(buf_load),
      .o_grant  (load_grant),
      .o_index  (load_sel),
      .o_valid  (arb_valid)
  );

  // ---------------------------------------------------------------------
  // Boot sweep
  // ---------------------------------------------------------------------
  logic sweep_busy_r;
  logic sweep_first_r;
  logic [31:0] sweep_left_r;
  blk_t sweep_blk_r;
  axi_addr_t sweep_addr;
  logic sweep_want;
  logic sweep_load;
  logic sweep_done_r;
  logic [WR_IDS-1:0] wr_busy_r;

  // The address of sweep_blk_r is ready one cycle after it changes. Writes
  // leave at most every other cycle, and the first waits one cycle.
  assign sweep_want = sweep_busy_r && !sweep_first_r && (sweep_left_r != '0);

  pvh_dmem_addr u_sweep_addr (
      .i_clk (i_clk),
      .i_base(i_cfg.dir_base),
      .i_load(1'b1),
      .i_blk (sweep_blk_r),
      .o_addr(sweep_addr)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_busy_r  <= 1'b0;
      sweep_first_r <= 1'b0;
      sweep_left_r  <= '0;
      sweep_blk_r   <= '0;
      sweep_done_r  <= 1'b0;
    end else begin
      sweep_done_r  <= 1'b0;
      sweep_first_r <= 1'b0;
      if (!sweep_busy_r) begin
        if (i_sweep_start) begin
          sweep_busy_r  <= 1'b1;
          sweep_first_r <= 1'b1;
          sweep_left_r  <= i_cfg.dir_blocks;
          sweep_blk_r   <= '0;
        end
      end else if (sweep_load) begin
        sweep_left_r <= sweep_left_r - 1'b1;
        sweep_blk_r  <= sweep_blk_r + 1'b1;
      end else if (!sweep_first_r && !sweep_want && (wr_busy_r == '0) && !wr_valid_r) begin
        // Every block written and acknowledged
        sweep_busy_r <= 1'b0;
        sweep_done_r <= 1'b1;
      end
    end
  end

  assign o_sweep_busy = sweep_busy_r;
  assign o_sweep_done = sweep_done_r;

  // ---------------------------------------------------------------------
  // Write register
  // ---------------------------------------------------------------------
  logic wr_free;
  logic [5:0] wr_next_id_r;
  logic wr_id_ok;
  logic wr_load;
  axi_addr_t wr_addr_r;
  logic [5:0] wr_id_r;
  logic [BLOCK_BYTES-1:0] wr_strb_r;
  dir_block_t wr_data_r;

  // The register loads only when empty, so AWREADY reaches no decision here.
  // One write every two cycles is more than the victims need.
  assign wr_fire    = wr_valid_r && i_wr_ready;
  assign wr_free    = !wr_valid_r;
  assign wr_id_ok   = !wr_busy_r[wr_next_id_r];
  assign wr_load    = wr_free && wr_id_ok && (sweep_want || arb_valid);

  // The sweep goes first
  assign sweep_load = wr_load && sweep_want;
  assign buf_load   = wr_load && !sweep_want;

  // Write ids are handed out in turn and each stays busy until its response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r   <= 1'b0;
      wr_next_id_r <= '0;
      wr_busy_r    <= '0;
    end else begin
      if (wr_load) begin
        wr_valid_r   <= 1'b1;
        wr_next_id_r <= wr_next_id_r + 1'b1;
      end else if (i_wr_ready) begin
        wr_valid_r <= 1'b0;
      end
      for (int unsigned id = 0; id < WR_IDS; id++) begin
        if (wr_load && (wr_next_id_r == 6'(id))) begin
          wr_busy_r[id] <= 1'b1;
        end else if (i_wr_done_valid && (i_wr_done_idx == 6'(id))) begin
          wr_busy_r[id] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_load) begin
      wr_id_r <= wr_next_id_r;
    end
    if (sweep_load) begin
      wr_src_r  <= SRC_SWEEP;
      wr_blk_r  <= sweep_blk_r;
      wr_addr_r <= sweep_addr;
      wr_strb_r <= '1;
      wr_data_r <= idle_block;
    end else if (buf_load) begin
      wr_src_r  <= SRC_BUFFER;
      wr_slot_r <= load_sel;
      wr_blk_r  <= buf_blk_r[load_sel];
      wr_addr_r <= buf_addr_r[load_sel];
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        wr_strb_r[e*ENTRY_BYTES+:ENTRY_BYTES] <= {ENTRY_BYTES{buf_mask_r[load_sel][e]}};
      end
      wr_data_r <= dir_block_t'(buf_data_r[load_sel]);
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr_addr  = wr_addr_r;
  assign o_wr_idx   = wr_id_r;
  assign o_wr_strb  = wr_strb_r;
  assign o_wr_data  = wr_data_r;

  // Status of shared blocks that this unit does not need
  logic unused_ok;
  assign unused_ok = ^{i_cfg, transit_count, buf_resv};

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  logic wr_hold;

  assign wr_hold = o_wr_valid && !i_wr_ready;

  a_take_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vcrd_take |-> o_vcrd_avail);
  a_transit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vcrd_take |-> !transit_full);
  a_post_has_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_post_valid |-> (probe_hit_r != '0) || o_vcrd_avail);
  a_one_opening :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_vcrd_take && i_post_valid));
  a_merge_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(probe_hit_r));
  a_merge_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    post_merge |-> ((probe_hit_r & buf_open) == probe_hit_r) &&
                   (buf_blk_r[vic_idx_t'(lowest_index(
      PICK_W'(probe_hit_r)
  ))] == i_post.blk));
  // No two open entries hold one block, so a merge has one place to go
  for (genvar v = 0; v < VICTIMS; v++) begin : g_a_entry
    a_new_post_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      post_new |-> !(buf_open[v] && (buf_blk_r[v] == i_post.blk)));
    for (genvar w = v + 1; w < VICTIMS; w++) begin : g_other
      a_open_blocks_apart :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(buf_open[v] && buf_open[w] && (buf_blk_r[v] == buf_blk_r[w])));
    end
  end
  a_victim_into_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    victim_fire |-> buf_resv[transit_head] && (buf_blk_r[transit_head] == i_victim.blk));
  a_entry_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    addr_load_r |-> (new_addr == dir_block_addr(
      i_cfg, $past(new_blk_r)
  )));
  a_sweep_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sweep_load |-> (sweep_addr == dir_block_addr(
      i_cfg, sweep_blk_r
  )));
  a_wr_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_done_valid |-> wr_busy_r[i_wr_done_idx]);
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_hold |=> o_wr_valid && $stable(
      {o_wr_addr, o_wr_idx, o_wr_strb, o_wr_data}
  ));
  a_victim_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_victim_valid && !o_victim_ready |=> i_victim_valid);
  a_load_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_load |-> $onehot(load_grant));
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sweep_load && buf_load));
`endif

endmodule
