// Formal harness of pvh_dcache_state at 2 trackers and 16 sets, with D3
// and the fill path as free inputs held to the rules of pvh_dcache. An
// install names the way the fill buffer held a cycle before.
module fv_dcache_state
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS = 2,
    parameter int unsigned SETS     = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [             1:0][$clog2(SETS)-1:0] i_rd_set,
    input logic [$clog2(SETS)-1:0]                   i_cur_set,
    input logic [$clog2(SETS)-1:0]                   i_fb_set,
    input way_t                                      i_fb_way,

    input logic [$clog2(SETS)-1:0] i_d3_set,
    input logic                    i_alloc,
    input way_t                    i_alloc_way,
    input logic                    i_alloc_evict,
    input logic                    i_touch,
    input way_t                    i_touch_way,
    input logic                    i_dirty,
    input way_t                    i_dirty_way,
    input logic [        WAYS-1:0] i_drop,

    input logic i_park_upd,
    input trk_t i_park_trk,
    input logic i_park_on_pending,
    input way_t i_park_way,

    input logic                    i_inst_valid,
    input logic                    i_inst_dirty,
    input logic                    i_evict_done,
    input logic [$clog2(SETS)-1:0] i_evict_set,
    input way_t                    i_evict_way
);

  localparam int unsigned SET_W = $clog2(SETS);

  typedef logic [SET_W-1:0] index_t;

  // Reset in the first cycle, and at any time later
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------
  logic   [WAYS-1:0] cur_pending;
  logic   [WAYS-1:0] cur_cand;
  logic              park_fill;
  logic              install_valid;
  set_t              install_set;
  way_t              install_way;
  logic              way_free_valid;
  set_t              way_free_set;
  index_t            fill_set_r;
  way_t              fill_way_r;

  // A pass parks on a fill it allocated, or on a pending way it hit
  assign park_fill = i_park_upd && (i_alloc || i_park_on_pending);

  pvh_dcache_state #(
      .TRACKERS(TRACKERS),
      .SETS    (SETS)
  ) u_state (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_set        (i_rd_set),
      .o_rd_valid      (),
      .o_rd_dirty      (),
      .o_rd_pending    (),
      .o_rd_evicting   (),
      .o_rd_protected  (),
      .o_rd_plru       (),
      .i_cur_set       (i_cur_set),
      .o_cur_pending   (cur_pending),
      .o_cur_cand      (cur_cand),
      .i_fb_set        (i_fb_set),
      .i_fb_way        (i_fb_way),
      .o_fb_evicting   (),
      .o_fb_pending    (),
      .i_d3_set        (i_d3_set),
      .i_alloc         (i_alloc),
      .i_alloc_way     (i_alloc_way),
      .i_alloc_evict   (i_alloc_evict),
      .i_touch         (i_touch),
      .i_touch_way     (i_touch_way),
      .i_dirty         (i_dirty),
      .i_dirty_way     (i_dirty_way),
      .i_drop          (i_drop),
      .i_park_upd      (i_park_upd),
      .i_park_trk      (i_park_trk),
      .i_park_fill     (park_fill),
      .i_park_way      (i_alloc ? i_alloc_way : i_park_way),
      .i_inst_valid    (i_inst_valid),
      .i_inst_set      (fill_set_r),
      .i_inst_way      (fill_way_r),
      .i_inst_dirty    (i_inst_dirty),
      .i_evict_done    (i_evict_done),
      .i_evict_set     (i_evict_set),
      .i_evict_way     (i_evict_way),
      .o_install_valid (install_valid),
      .o_install_set   (install_set),
      .o_install_way   (install_way),
      .o_way_free_valid(way_free_valid),
      .o_way_free_set  (way_free_set)
  );

  // ---------------------------------------------------------------------
  // Environment: D3 and the fill path as pvh_dcache drives them
  // ---------------------------------------------------------------------
  index_t cur_set_r;

  always_ff @(posedge i_clk) begin
    cur_set_r  <= i_cur_set;
    fill_set_r <= i_fb_set;
    fill_way_r <= i_fb_way;
  end

  always_comb begin
    if (i_rst_n) begin
      assume (!i_park_upd || (i_d3_set == cur_set_r));
      assume (!i_alloc || i_park_upd);
      assume (!i_park_on_pending || cur_pending[i_park_way]);
      assume (int'(i_park_trk) < TRACKERS);
      assume (!i_alloc || (!u_state.pending_r[i_d3_set][i_alloc_way] &&
                           !u_state.evicting_r[i_d3_set][i_alloc_way] &&
                           !u_state.protected_r[i_d3_set][i_alloc_way]));
      assume (!i_inst_valid || (u_state.pending_r[fill_set_r][fill_way_r] &&
                                !u_state.evicting_r[fill_set_r][fill_way_r]));
      assume (!i_evict_done || (u_state.evicting_r[i_evict_set][i_evict_way] &&
                                u_state.pending_r[i_evict_set][i_evict_way]));
      assume (!(i_alloc && i_inst_valid) || (i_d3_set != fill_set_r) || (i_alloc_way != fill_way_r));
      assume (!i_dirty || (!u_state.pending_r[i_d3_set][i_dirty_way] &&
                           !(i_alloc && (i_alloc_way == i_dirty_way))));
    end
  end

  // ---------------------------------------------------------------------
  // Model: installs announced since each way was allocated, the trackers
  // parked on a fill, and the busy state of every way a cycle ago
  // ---------------------------------------------------------------------
  logic   [    SETS-1:0][WAYS-1:0] announced_r;
  logic   [TRACKERS-1:0]           parked_r;
  index_t [TRACKERS-1:0]           parked_set_r;
  way_t   [TRACKERS-1:0]           parked_way_r;
  logic   [    SETS-1:0][WAYS-1:0] busy;
  logic   [    SETS-1:0][WAYS-1:0] busy_r;
  logic   [    SETS-1:0]           free_mark_r;
  logic   [    SETS-1:0]           free_pend_r;

  assign busy = u_state.pending_r | u_state.evicting_r | u_state.protected_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      announced_r <= '0;
      parked_r    <= '0;
      busy_r      <= '0;
      free_mark_r <= '0;
      free_pend_r <= '0;
    end else begin
      if (install_valid) begin
        announced_r[install_set[SET_W-1:0]][install_way] <= 1'b1;
      end
      if (i_alloc) begin
        announced_r[i_d3_set][i_alloc_way] <= 1'b0;
      end
      if (i_park_upd) begin
        parked_r[i_park_trk] <= park_fill;
      end
      busy_r      <= busy;
      free_mark_r <= u_state.free_set;
      free_pend_r <= u_state.free_pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (park_fill) begin
      parked_set_r[i_park_trk] <= i_d3_set;
      parked_way_r[i_park_trk] <= i_alloc ? i_alloc_way : i_park_way;
    end
  end

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
  // A pass parks only on a fill whose install is still to be announced,
  // in this cycle at the earliest
  a_fill_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(park_fill && !i_alloc) || !announced_r[i_d3_set][i_park_way]);

  // Every install is announced in its own cycle
  a_install_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_inst_valid || (install_valid && (install_set == set_t'(fill_set_r)) &&
                        (install_way == fill_way_r)));

  // The way a tracker is parked on is pending or, once installed, protected
  // from victim choice until the tracker's next pass leaves D3
  for (genvar t = 0; t < TRACKERS; t++) begin : g_parked
    a_park_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !parked_r[t] || (u_state.pending_r[parked_set_r[t]][parked_way_r[t]] ||
                         u_state.protected_r[parked_set_r[t]][parked_way_r[t]]));
  end

  // A way that stops being busy marks its set for a way-free wake-up, and
  // a mark is only cleared by the wake-up of its set
  for (genvar s = 0; s < SETS; s++) begin : g_free
    a_free_marked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((busy_r[s] & ~busy[s]) == '0) || free_mark_r[s]);
    a_free_announced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(free_pend_r[s] && !u_state.free_pend_r[s]) ||
        (way_free_valid && (way_free_set == set_t'(s))));
  end

  // Scenarios the proof covers
  c_park_install :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      parked_r[0] && install_valid && (install_set == set_t'(parked_set_r[0])) &&
      (install_way == parked_way_r[0]));
  c_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_state.release_go_r);
  c_way_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) way_free_valid && (way_free_set != '0));

endmodule
