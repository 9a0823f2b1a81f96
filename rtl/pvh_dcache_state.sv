// Directory-cache way state in flops: valid, dirty, pending (fill
// outstanding), evicting (dirty victim not yet read out), protected and the
// tree pseudo-LRU bits of every set. A table indexed by tracker remembers the
// way each tracker is parked on. An installed way stays protected from victim
// choice until every tracker parked on it has sent its next pass through D3,
// and then the way-free wake-up for its set goes out.
module pvh_dcache_state
  import pvh_pkg::*;
#(
    parameter  int unsigned TRACKERS = FULL_TRACKERS,
    parameter  int unsigned SETS     = FULL_SETS,
    localparam int unsigned SET_W    = $clog2(SETS),
    localparam int unsigned PLRU_W   = WAYS - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // D0 snapshots of two sets
    input  logic [1:0][ SET_W-1:0] i_rd_set,
    output logic [1:0][  WAYS-1:0] o_rd_valid,
    output logic [1:0][  WAYS-1:0] o_rd_dirty,
    output logic [1:0][  WAYS-1:0] o_rd_pending,
    output logic [1:0][  WAYS-1:0] o_rd_evicting,
    output logic [1:0][  WAYS-1:0] o_rd_protected,
    output logic [1:0][PLRU_W-1:0] o_rd_plru,

    // D3 re-check: the set in D2 now, its state as D3 will find it next cycle
    input  logic [SET_W-1:0] i_cur_set,
    output logic [ WAYS-1:0] o_cur_pending,
    output logic [ WAYS-1:0] o_cur_cand,

    // Way waiting in the fill buffer
    input  logic [SET_W-1:0] i_fb_set,
    input  way_t             i_fb_way,
    output logic             o_fb_evicting,
    output logic             o_fb_pending,

    // D3 updates, all to set i_d3_set
    input logic [SET_W-1:0] i_d3_set,
    input logic             i_alloc,
    input way_t             i_alloc_way,
    input logic             i_alloc_evict,
    input logic             i_touch,
    input way_t             i_touch_way,
    input logic             i_dirty,
    input way_t             i_dirty_way,
    input logic [ WAYS-1:0] i_drop,

    // Park table: a tracker pass left D3, and whether it parked on a fill
    input logic i_park_upd,
    input trk_t i_park_trk,
    input logic i_park_fill,
    input way_t i_park_way,

    // Fill path
    input logic             i_inst_valid,
    input logic [SET_W-1:0] i_inst_set,
    input way_t             i_inst_way,
    input logic             i_inst_dirty,
    input logic             i_evict_done,
    input logic [SET_W-1:0] i_evict_set,
    input way_t             i_evict_way,

    // Wake-ups
    output logic o_install_valid,
    output set_t o_install_set,
    output way_t o_install_way,
    output logic o_way_free_valid,
    output set_t o_way_free_set
);

  localparam int unsigned TRK_IDX_W = $clog2(TRACKERS);
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = SETS / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned IN_GROUP_W = $clog2(GROUP);

  // Way state
  logic [SETS-1:0][WAYS-1:0] valid_r;
  logic [SETS-1:0][WAYS-1:0] dirty_r;
  logic [SETS-1:0][WAYS-1:0] pending_r;
  logic [SETS-1:0][WAYS-1:0] evicting_r;
  logic [SETS-1:0][WAYS-1:0] protected_r;
  logic [SETS-1:0][PLRU_W-1:0] plru_r;

  // Park table
  logic [TRACKERS-1:0] park_valid_r;
  logic [TRACKERS-1:0][SET_W-1:0] park_set_r;
  way_t [TRACKERS-1:0] park_way_r;
  logic [TRK_IDX_W-1:0] park_idx;
  logic park_same;

  // Protection release
  logic release_chk_r;
  logic [SET_W-1:0] release_set_r;
  way_t release_way_r;
  logic release_match;
  logic release_go;
  logic release_go_r;
  logic [SET_W-1:0] release_go_set_r;
  way_t release_go_way_r;
  logic inst_match;
  logic [TRACKERS-1:0] next_hits;
  logic next_match;
  logic next_match_r;
  logic [TRACKERS-1:0] release_hits;

  // Way-free wake-ups
  logic [SETS-1:0] free_pend_r;
  logic [SETS-1:0] free_set;
  logic [SETS-1:0] free_first;
  logic free_any;
  logic [SET_W-1:0] free_pick;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0] group_first;
  logic [GROUP_W-1:0] group_pick;
  logic [GROUP-1:0] group_bits;
  logic [GROUP-1:0] bit_first;
  logic [IN_GROUP_W-1:0] bit_pick;

  // D3 re-check
  logic [WAYS-1:0] inst_here;
  logic [WAYS-1:0] evict_here;
  logic [WAYS-1:0] release_here;
  logic [WAYS-1:0] cur_pending_nxt;
  logic [WAYS-1:0] cur_blocked_nxt;
  logic [WAYS-1:0] cur_pending_r;
  logic [WAYS-1:0] cur_cand_r;

  // Dirty marks
  logic dirty_upd_r;
  logic [SET_W-1:0] dirty_set_r;
  way_t dirty_way_r;
  logic way_free_valid_r;
  logic [SET_W-1:0] way_free_set_r;

  // Point every node on the way's path away from it
  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] bits, way_t way);
    logic [PLRU_W-1:0] touched;
    touched = bits;
    touched[0] = !way[2];
    touched[1+way[2]] = !way[1];
    touched[3+way[2:1]] = !way[0];
    return touched;
  endfunction

  // Reads
  for (genvar port = 0; port < 2; port++) begin : g_rd
    assign o_rd_valid[port] = valid_r[i_rd_set[port]];
    assign o_rd_dirty[port] = dirty_r[i_rd_set[port]];
    assign o_rd_pending[port] = pending_r[i_rd_set[port]];
    assign o_rd_evicting[port] = evicting_r[i_rd_set[port]];
    assign o_rd_protected[port] = protected_r[i_rd_set[port]];
    assign o_rd_plru[port] = plru_r[i_rd_set[port]];
  end

  // The next state of the set in D2, so that D3 decides from registers.
  // Only the fill path and a protection release can change that set now.
  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      inst_here[way] = i_inst_valid && (i_inst_set == i_cur_set) && (i_inst_way == WAY_W'(way));
      evict_here[way] = i_evict_done && (i_evict_set == i_cur_set) && (i_evict_way == WAY_W'(way));
      release_here[way] = release_go_r && (release_go_set_r == i_cur_set) &&
          (release_go_way_r == WAY_W'(way));
    end
    cur_pending_nxt = pending_r[i_cur_set] & ~inst_here;
    cur_blocked_nxt = cur_pending_nxt | (evicting_r[i_cur_set] & ~evict_here) |
        (protected_r[i_cur_set] & ~release_here) | (inst_here & {WAYS{inst_match}});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_pending_r <= '0;
      cur_cand_r    <= '0;
    end else begin
      cur_pending_r <= cur_pending_nxt;
      cur_cand_r    <= ~cur_blocked_nxt;
    end
  end

  assign o_cur_pending = cur_pending_r;
  assign o_cur_cand = cur_cand_r;

  assign o_fb_evicting = evicting_r[i_fb_set][i_fb_way];
  assign o_fb_pending = pending_r[i_fb_set][i_fb_way];

  // Trackers still parked on the installed way, or on the way whose last
  // parked tracker may just have left. A park decided in D3 this cycle
  // counts too.
  //
  // The install always names the way the fill buffer held in the cycle
  // before, so we search the park table for that way a cycle ahead, with
  // this cycle's park update applied. Only the D3 park of the install cycle
  // itself is compared late, which keeps the table search off the path to
  // the way state.
  always_comb begin
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      if (i_park_upd && (park_idx == TRK_IDX_W'(trk))) begin
        next_hits[trk] = i_park_fill && (i_d3_set == i_fb_set) && (i_park_way == i_fb_way);
      end else begin
        next_hits[trk] = park_valid_r[trk] && (park_set_r[trk] == i_fb_set) &&
            (park_way_r[trk] == i_fb_way);
      end
      release_hits[trk] = park_valid_r[trk] && (park_set_r[trk] == release_set_r) &&
          (park_way_r[trk] == release_way_r);
    end
  end

  assign next_match = |next_hits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_match_r <= 1'b0;
    end else begin
      next_match_r <= next_match;
    end
  end

  assign inst_match = next_match_r ||
      (i_park_upd && i_park_fill && (i_d3_set == i_inst_set) && (i_park_way == i_inst_way));
  assign release_match = |release_hits ||
      (i_park_upd && i_park_fill && (i_d3_set == release_set_r) && (i_park_way == release_way_r));
  assign release_go = release_chk_r && !release_match && protected_r[release_set_r][release_way_r];

  // Way state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      dirty_r     <= '0;
      pending_r   <= '0;
      evicting_r  <= '0;
      protected_r <= '0;
      plru_r      <= '0;
    end else begin
      for (int unsigned set = 0; set < SETS; set++) begin
        for (int unsigned way = 0; way < WAYS; way++) begin
          // D3
          if (SET_W'(set) == i_d3_set) begin
            if (i_alloc && (i_alloc_way == WAY_W'(way))) begin
              valid_r[set][way]     <= 1'b1;
              dirty_r[set][way]     <= 1'b0;
              pending_r[set][way]   <= 1'b1;
              evicting_r[set][way]  <= i_alloc_evict;
              protected_r[set][way] <= 1'b0;
            end
            if (i_drop[way]) begin
              valid_r[set][way] <= 1'b0;
            end
          end

          // Marked one cycle after D3, after the snapshot of a pass of the
          // set taken in that cycle. That pass's D1 marks the way itself
          // from the write buffer.
          if (dirty_upd_r && (SET_W'(set) == dirty_set_r) && (dirty_way_r == WAY_W'(way))) begin
            dirty_r[set][way] <= 1'b1;
          end

          // Fill path
          if (i_inst_valid && (SET_W'(set) == i_inst_set) && (i_inst_way == WAY_W'(way))) begin
            pending_r[set][way]   <= 1'b0;
            dirty_r[set][way]     <= i_inst_dirty;
            protected_r[set][way] <= inst_match;
          end
          if (i_evict_done && (SET_W'(set) == i_evict_set) && (i_evict_way == WAY_W'(way))) begin
            evicting_r[set][way] <= 1'b0;
          end
          if (release_go_r && (SET_W'(set) == release_go_set_r) &&
              (release_go_way_r == WAY_W'(way))) begin
            protected_r[set][way] <= 1'b0;
          end
        end

        if (i_touch && (SET_W'(set) == i_d3_set)) begin
          plru_r[set] <= plru_touch(plru_r[set], i_touch_way);
        end
      end
    end
  end

  // Park table
  assign park_idx = TRK_IDX_W'(i_park_trk);
  assign park_same = park_valid_r[park_idx] && i_park_fill &&
      (park_set_r[park_idx] == i_d3_set) && (park_way_r[park_idx] == i_park_way);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r  <= '0;
      release_chk_r <= 1'b0;
      release_go_r  <= 1'b0;
    end else begin
      release_go_r <= release_go;
      if (i_park_upd) begin
        park_valid_r[park_idx] <= i_park_fill;
      end
      release_chk_r <= i_park_upd && park_valid_r[park_idx] && !park_same;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_park_upd && i_park_fill) begin
      park_set_r[park_idx] <= i_d3_set;
      park_way_r[park_idx] <= i_park_way;
    end
    if (i_park_upd) begin
      release_set_r <= park_set_r[park_idx];
      release_way_r <= park_way_r[park_idx];
    end
    release_go_set_r <= release_set_r;
    release_go_way_r <= release_way_r;
  end

  // Way-free wake-ups, one set a cycle
  always_comb begin
    free_set = '0;
    if (i_inst_valid && !inst_match) begin
      free_set[i_inst_set] = 1'b1;
    end
    if (release_go_r) begin
      free_set[release_go_set_r] = 1'b1;
    end
  end

  // Lowest pending set: first the group of eight, then the set within it
  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      group_any[group] = (free_pend_r[group*GROUP+:GROUP] != '0);
    end
  end

  assign group_first = group_any & (~group_any + 1'b1);
  assign free_any = (group_any != '0);

  always_comb begin
    group_pick = '0;
    group_bits = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (group_first[group]) begin
        group_pick = group_pick | GROUP_W'(group);
        group_bits = group_bits | free_pend_r[group*GROUP+:GROUP];
      end
    end
  end

  assign bit_first = group_bits & (~group_bits + 1'b1);

  always_comb begin
    bit_pick = '0;
    for (int unsigned index = 0; index < GROUP; index++) begin
      if (bit_first[index]) begin
        bit_pick = bit_pick | IN_GROUP_W'(index);
      end
    end
    for (int unsigned set = 0; set < SETS; set++) begin
      free_first[set] = group_first[set/GROUP] && bit_first[set%GROUP];
    end
  end

  assign free_pick = {group_pick, bit_pick};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_pend_r      <= '0;
      way_free_valid_r <= 1'b0;
      dirty_upd_r      <= 1'b0;
    end else begin
      dirty_upd_r <= i_dirty;
      for (int unsigned set = 0; set < SETS; set++) begin
        if (free_set[set]) begin
          free_pend_r[set] <= 1'b1;
        end else if (free_first[set]) begin
          free_pend_r[set] <= 1'b0;
        end
      end
      way_free_valid_r <= free_any;
    end
  end

  always_ff @(posedge i_clk) begin
    dirty_set_r    <= i_d3_set;
    dirty_way_r    <= i_dirty_way;
    way_free_set_r <= free_pick;
  end

  // The install wakes its parked passes in its own cycle. A pass that D3
  // parks on the way in that cycle is woken by the same install, and from
  // the next cycle on the re-check sees the way no longer pending.
  assign o_install_valid = i_inst_valid;
  assign o_install_set = set_t'(i_inst_set);
  assign o_install_way = i_inst_way;
  assign o_way_free_valid = way_free_valid_r;
  assign o_way_free_set = set_t'(way_free_set_r);

  // Assertions
`ifndef SYNTHESIS
  a_alloc_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> !pending_r[i_d3_set][i_alloc_way] && !evicting_r[i_d3_set][i_alloc_way] &&
      !protected_r[i_d3_set][i_alloc_way]);
  a_install_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inst_valid |-> pending_r[i_inst_set][i_inst_way] && !evicting_r[i_inst_set][i_inst_way]);
  a_evict_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evict_done |-> evicting_r[i_evict_set][i_evict_way] && pending_r[i_evict_set][i_evict_way]);
  a_dirty_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dirty_upd_r |-> !pending_r[dirty_set_r][dirty_way_r]);
  a_evicting_is_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (evicting_r & ~pending_r) == '0);
  a_protected_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (protected_r & pending_r) == '0);
  a_alloc_not_installing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_alloc && i_inst_valid) |-> (i_d3_set != i_inst_set) || (i_alloc_way != i_inst_way));
  logic [SET_W-1:0] fb_set_r;
  way_t fb_way_r;

  always_ff @(posedge i_clk) begin
    fb_set_r <= i_fb_set;
    fb_way_r <= i_fb_way;
  end

  a_install_from_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inst_valid |-> (i_inst_set == fb_set_r) && (i_inst_way == fb_way_r));
  a_trk_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_park_upd |-> (32'(i_park_trk) < TRACKERS));
`endif

endmodule
