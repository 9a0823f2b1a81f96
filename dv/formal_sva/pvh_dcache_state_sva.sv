// Simulation form of the park-state proof, bound into pvh_dcache_state. The
// rules the proof assumes of D3 are checked here as assertions.
module pvh_dcache_state_sva
  import pvh_pkg::*;
#(
    parameter int unsigned TRACKERS = FULL_TRACKERS,
    parameter int unsigned SETS     = FULL_SETS,
    parameter int unsigned SET_W    = $clog2(SETS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SET_W-1:0] i_cur_set,
    input logic [ WAYS-1:0] o_cur_pending,
    input logic [SET_W-1:0] i_d3_set,
    input logic             i_alloc,
    input way_t             i_alloc_way,
    input logic             i_park_upd,
    input trk_t             i_park_trk,
    input logic             i_park_fill,
    input way_t             i_park_way,
    input logic             i_inst_valid,
    input logic [SET_W-1:0] i_inst_set,
    input way_t             i_inst_way,
    input logic             o_install_valid,
    input set_t             o_install_set,
    input way_t             o_install_way,
    input logic             o_way_free_valid,
    input set_t             o_way_free_set,

    // Way state and wake-up marks
    input logic [SETS-1:0][WAYS-1:0] i_pending,
    input logic [SETS-1:0][WAYS-1:0] i_evicting,
    input logic [SETS-1:0][WAYS-1:0] i_protected,
    input logic [SETS-1:0]           i_free_set,
    input logic [SETS-1:0]           i_free_pend
);

  typedef logic [SET_W-1:0] index_t;

  // Installs announced since each way was allocated, trackers parked on a
  // fill, and last cycle's busy ways and marks
  logic   [    SETS-1:0][WAYS-1:0] announced_r;
  logic   [TRACKERS-1:0]           parked_r;
  index_t                          parked_set_r[TRACKERS];
  way_t                            parked_way_r[TRACKERS];
  index_t                          cur_set_r;
  logic   [    SETS-1:0][WAYS-1:0] busy;
  logic   [    SETS-1:0][WAYS-1:0] busy_r;
  logic   [    SETS-1:0]           free_set_r;
  logic   [    SETS-1:0]           free_pend_r;

  assign busy = i_pending | i_evicting | i_protected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      announced_r <= '0;
      parked_r    <= '0;
      busy_r      <= '0;
      free_set_r  <= '0;
      free_pend_r <= '0;
    end else begin
      if (o_install_valid) begin
        announced_r[o_install_set[SET_W-1:0]][o_install_way] <= 1'b1;
      end
      if (i_alloc) begin
        announced_r[i_d3_set][i_alloc_way] <= 1'b0;
      end
      if (i_park_upd && (int'(i_park_trk) < TRACKERS)) begin
        parked_r[i_park_trk] <= i_park_fill;
      end
      busy_r      <= busy;
      free_set_r  <= i_free_set;
      free_pend_r <= i_free_pend;
    end
  end

  always_ff @(posedge i_clk) begin
    cur_set_r  <= i_cur_set;
    if (i_park_upd && i_park_fill && (int'(i_park_trk) < TRACKERS)) begin
      parked_set_r[i_park_trk] <= i_d3_set;
      parked_way_r[i_park_trk] <= i_park_way;
    end
  end

  // D3 as the proof assumes it
  a_d3_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park_upd |-> i_d3_set == cur_set_r);
  a_park_rechecked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_park_upd && i_park_fill && !i_alloc |-> o_cur_pending[i_park_way]);
  a_alloc_parks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> i_park_upd && i_park_fill && (i_park_way == i_alloc_way));

  // No parked pass misses its wake-up
  a_fill_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_park_upd && i_park_fill && !i_alloc |-> !announced_r[i_d3_set][i_park_way]);
  a_install_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inst_valid |-> o_install_valid && (o_install_set == set_t'(i_inst_set)) &&
                       (o_install_way == i_inst_way));

  // The block a parked pass waits for stays in the cache
  for (genvar t = 0; t < TRACKERS; t++) begin : g_parked
    a_park_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        parked_r[t] |-> i_pending[parked_set_r[t]][parked_way_r[t]] ||
                        i_protected[parked_set_r[t]][parked_way_r[t]]);
  end

  // A way that stops being busy marks its set, and only the set's way-free
  // wake-up clears the mark
  for (genvar s = 0; s < SETS; s++) begin : g_free
    a_free_marked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (busy_r[s] & ~busy[s]) != '0 |-> free_set_r[s]);
    a_free_announced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        free_pend_r[s] && !i_free_pend[s] |-> o_way_free_valid && (o_way_free_set == set_t'(s)));
  end

endmodule

bind pvh_dcache_state pvh_dcache_state_sva #(
    .TRACKERS(TRACKERS),
    .SETS    (SETS)
) u_dcache_state_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cur_set       (i_cur_set),
    .o_cur_pending   (o_cur_pending),
    .i_d3_set        (i_d3_set),
    .i_alloc         (i_alloc),
    .i_alloc_way     (i_alloc_way),
    .i_park_upd      (i_park_upd),
    .i_park_trk      (i_park_trk),
    .i_park_fill     (i_park_fill),
    .i_park_way      (i_park_way),
    .i_inst_valid    (i_inst_valid),
    .i_inst_set      (i_inst_set),
    .i_inst_way      (i_inst_way),
    .o_install_valid (o_install_valid),
    .o_install_set   (o_install_set),
    .o_install_way   (o_install_way),
    .o_way_free_valid(o_way_free_valid),
    .o_way_free_set  (o_way_free_set),
    .i_pending       (pending_r),
    .i_evicting      (evicting_r),
    .i_protected     (protected_r),
    .i_free_set      (free_set),
    .i_free_pend     (free_pend_r)
);
