// Front of the directory-cache pipeline. D0 takes the tracker pass, or else a
// scrub pass, when its set has nothing in D1 to D3, and reads the tags and
// the way state. A scrub pass also waits for a write of its set in a write
// buffer. D1 compares copy A's raw tags, picks the hit or a victim, and
// reads the data word from the hit way's bank. D1 holds for a cycle when a
// D3 write or the fill path needs the bank it reads, and while a write of
// its own set is still buffered.
module pvh_dcache_front
  import pvh_pkg::*;
#(
    parameter  int unsigned SETS        = FULL_SETS,
    parameter  int unsigned ERR_DEPTH   = 4,
    localparam int unsigned SET_W       = $clog2(SETS),
    localparam int unsigned PLRU_W      = WAYS - 1,
    localparam int unsigned ERR_COUNT_W = $clog2(ERR_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tracker passes
    input  logic  i_pass_valid,
    output logic  o_pass_ready,
    input  pass_t i_pass,
    input  logic  i_pass_kill,
    input  logic  i_pass_bad,

    // Scrub passes by location
    input  logic i_scrub_valid,
    output logic o_scrub_ready,
    input  set_t i_scrub_set,
    input  way_t i_scrub_way,
    input  logic i_scrub_word,

    // Later stages, for the stall rules
    input logic                              i_d2_valid,
    input logic [      SET_W-1:0]            i_d2_set,
    input logic                              i_d2_scrub,
    input logic                              i_d3_valid,
    input logic [      SET_W-1:0]            i_d3_set,
    input logic                              i_d3_scrub,
    input way_t                              i_d3_way,
    input logic                              i_d3_may_write,
    input logic [ DATA_BANKS-1:0]            i_wb_full,
    input logic [ DATA_BANKS-1:0][SET_W-1:0] i_wb_set,
    input logic                              i_data_hold_req,
    input logic [ERR_COUNT_W-1:0]            i_err_count,
    input logic                              i_ue_busy,

    // Tag read and compare
    output logic             o_tag_re,
    output logic [SET_W-1:0] o_tag_raddr,
    output logic [ WAYS-1:0] o_tag_valid,
    output logic [TAG_W-1:0] o_tag,
    input  logic [ WAYS-1:0] i_hit,

    // Way state of the two sets D0 may take, tracker pass first
    output logic [1:0][ SET_W-1:0] o_snap_set,
    input  logic [1:0][  WAYS-1:0] i_snap_valid,
    input  logic [1:0][  WAYS-1:0] i_snap_dirty,
    input  logic [1:0][  WAYS-1:0] i_snap_pending,
    input  logic [1:0][  WAYS-1:0] i_snap_evicting,
    input  logic [1:0][  WAYS-1:0] i_snap_protected,
    input  logic [1:0][PLRU_W-1:0] i_snap_plru,

    // Data read
    output logic [DATA_BANKS-1:0] o_rd_en,
    output logic [     SET_W-1:0] o_rd_row,

    // D1 result, taken into D2 when o_d1_go is set
    output logic              o_d1_go,
    output logic              o_d1_live,
    output logic              o_d1_scrub,
    output pass_t             o_d1_pass,
    output logic  [SET_W-1:0] o_d1_set,
    output logic              o_d1_word,
    output way_t              o_d1_way,
    output logic              o_d1_hit,
    output logic              o_d1_hit_pending,
    output logic              o_d1_rd,
    output logic              o_d1_vic_ok,
    output way_t              o_d1_vic_way,
    output logic              o_d1_vic_evict,
    output logic  [TAG_W-1:0] o_d1_tag
);

  // Block indexes whose upper bits fit the stored tag
  localparam longint unsigned TAG_LIMIT = 64'd1 << TAG_W;
  // Cycles a scrub pass is refused before it goes ahead of the tracker
  localparam int unsigned SCRUB_WAIT = 16;
  localparam int unsigned SCRUB_WAIT_W = $clog2(SCRUB_WAIT);

  typedef logic [SET_W-1:0] dset_t;
  typedef logic [WAYS-1:0] way_vec_t;
  typedef logic [DATA_BANKS-1:0] bank_vec_t;

  // D0
  blk_t pass_blk;
  logic [ENT_IDX_W-1:0] pass_index;
  dset_t pass_set;
  dset_t scrub_set;
  logic pass_busy;
  logic scrub_busy;
  bank_vec_t pass_buffered;
  logic hold;
  logic hold_early;
  data_bank_t d3_bank;
  logic write_blocked;
  logic hold_write;
  logic err_room;
  logic scrub_idle;
  logic pass_ok;
  logic scrub_ok;
  logic [SCRUB_WAIT_W-1:0] scrub_wait_r;
  logic scrub_turn_r;
  logic pass_pick;
  dset_t d2_set_copy_r;
  dset_t d3_set_copy_r;
  logic take_pass;
  logic take_scrub;
  logic take;
  dset_t d0_set;

  // D1
  bank_vec_t d1_buffered_r;
  logic hold_buffered;
  logic d1_valid_r;
  logic d1_scrub_r;
  logic d1_first_r;
  logic d1_kill_r;
  pass_t d1_pass_r;
  dset_t d1_set_r;
  logic d1_word_r;
  way_t d1_key_r;
  way_t d1_scrub_way_r;
  logic [TAG_W-1:0] d1_tag_r;
  way_vec_t [1:0] d1_snap_valid_r;
  way_vec_t [1:0] d1_snap_dirty_r;
  way_vec_t [1:0] d1_snap_pending_r;
  way_vec_t [1:0] d1_snap_evicting_r;
  way_vec_t [1:0] d1_snap_protected_r;
  logic [1:0][PLRU_W-1:0] d1_snap_plru_r;
  way_vec_t d1_valid_ways;
  way_vec_t d1_dirty;
  way_vec_t d1_dirty_late;
  way_vec_t d1_pending;
  way_vec_t d1_evicting;
  way_vec_t d1_protected;
  logic [PLRU_W-1:0] d1_plru;
  logic d1_kill_now;
  logic d1_dead;
  pass_t d1_pass;
  way_vec_t rd_want;
  bank_vec_t rd_want_bank;
  way_vec_t rd_may_want;
  bank_vec_t rd_may_bank;
  bank_vec_t rd_en;
  way_vec_t cand;
  way_vec_t cand_free;
  way_t victim_way;

  function automatic way_t first_way(way_vec_t vec);
    way_t way;
    logic found;
    way   = '0;
    found = 1'b0;
    for (int unsigned index = 0; index < WAYS; index++) begin
      if (vec[index] && !found) begin
        way   = WAY_W'(index);
        found = 1'b1;
      end
    end
    return way;
  endfunction

  function automatic way_t onehot_way(way_vec_t vec);
    way_t way;
    way = '0;
    for (int unsigned index = 0; index < WAYS; index++) begin
      if (vec[index]) begin
        way = way | WAY_W'(index);
      end
    end
    return way;
  endfunction

  // Follow the tree, turning away from a subtree with no candidate
  function automatic way_t plru_pick(logic [PLRU_W-1:0] bits, way_vec_t mask);
    logic [3:0] half;
    logic [1:0] quarter;
    logic right;
    logic [1:0] node;
    way_t way;
    right = bits[0] ? (mask[7:4] != '0) : (mask[3:0] == '0);
    half = right ? mask[7:4] : mask[3:0];
    way[2] = right;
    right = bits[1+way[2]] ? (half[3:2] != '0) : (half[1:0] == '0);
    quarter = right ? half[3:2] : half[1:0];
    way[1] = right;
    node = {way[2], way[1]};
    way[0] = bits[3+node] ? quarter[1] : !quarter[0];
    return way;
  endfunction

  // ---------------------------------------------------------------------
  // D0: take a pass for a free set, read tags and way state
  // ---------------------------------------------------------------------

  assign pass_blk   = block_index(i_pass.addr);
  assign pass_index = entry_index(i_pass.addr);
  assign pass_set   = pass_blk[SET_W-1:0];
  assign scrub_set  = i_scrub_set[SET_W-1:0];

  // Sets of D2 and D3, followed here from D1. The D3 set register drives
  // the whole way state, and its fanout made the ready path too slow. The
  // copies differ from the stage registers only while the stage is empty.
  always_ff @(posedge i_clk) begin
    d2_set_copy_r <= d1_set_r;
    d3_set_copy_r <= d2_set_copy_r;
  end

  // Stall rule 1. A tracker pass does not wait for a write of its set in a
  // write buffer. The buffer nearly always drains in the cycle of the take,
  // and D1 holds in the rare case that it has not, so one set takes a pass
  // every four cycles rather than five. The buffer compare only goes into
  // a register. A scrub pass still waits for the buffer.
  always_comb begin
    pass_busy = (d1_valid_r && (d1_set_r == pass_set)) ||
        (i_d2_valid && (d2_set_copy_r == pass_set)) || (i_d3_valid && (d3_set_copy_r == pass_set));
    scrub_busy = (d1_valid_r && (d1_set_r == scrub_set)) ||
        (i_d2_valid && (d2_set_copy_r == scrub_set)) ||
        (i_d3_valid && (d3_set_copy_r == scrub_set));
    for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
      pass_buffered[bank] = i_wb_full[bank] && (i_wb_set[bank] == pass_set);
      scrub_busy = scrub_busy || (i_wb_full[bank] && (i_wb_set[bank] == scrub_set));
    end
  end

  // Stall rule 2: a D3 write to a full buffer holds D1 only when D1 reads
  // that bank. Otherwise the buffer drains in the same cycle.
  assign d3_bank = data_bank(set_t'(i_d3_set), i_d3_way);
  assign write_blocked = i_d3_may_write && i_wb_full[d3_bank];
  assign hold_write = write_blocked && rd_want_bank[d3_bank];
  assign hold = d1_valid_r && (hold_write || i_data_hold_req || hold_buffered);

  // D1 also holds while a write of its own set is still buffered, so it
  // never reads a word older than that write
  assign hold_buffered = ((d1_buffered_r & i_wb_full) != '0);

  // Early hold for D0. It assumes that a tracker pass hits in any valid way
  // that is not pending, so it covers the hold without the tag compare.
  // When it is set and D1 goes on after all, D0 takes nothing for a cycle.
  assign hold_early = d1_valid_r &&
      ((write_blocked && rd_may_bank[d3_bank]) || i_data_hold_req || hold_buffered);

  // Every pass in flight may queue one error record
  assign err_room = (32'(i_err_count) + 32'(d1_valid_r) + 32'(i_d2_valid) + 32'(i_d3_valid)) <
      ERR_DEPTH;
  assign scrub_idle = !(d1_valid_r && d1_scrub_r) && !(i_d2_valid && i_d2_scrub) &&
      !(i_d3_valid && i_d3_scrub) && !i_ue_busy;

  // A scrub pass yields to any valid tracker pass, also one whose set is
  // busy, so the scrub ready does not wait for the tracker's set compare.
  // Once it has been refused for SCRUB_WAIT cycles it has its turn, and the
  // tracker pass is refused until the scrub pass is taken. The turn is a
  // register, so it adds no logic ahead of the pass's own checks.
  assign pass_ok = i_rst_n && !hold_early && !pass_busy && err_room;
  assign scrub_ok = i_rst_n && !hold_early && !scrub_busy && err_room && scrub_idle;
  assign pass_pick = i_pass_valid && !scrub_turn_r;
  assign o_pass_ready = pass_ok && !scrub_turn_r;
  assign take_pass = i_pass_valid && o_pass_ready;
  assign o_scrub_ready = scrub_ok && !pass_pick;
  assign take_scrub = i_scrub_valid && o_scrub_ready;
  assign take = take_pass || take_scrub;
  assign d0_set = pass_pick ? pass_set : scrub_set;

  // Scrub turn
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_wait_r <= '0;
      scrub_turn_r <= 1'b0;
    end else if (!i_scrub_valid || take_scrub) begin
      scrub_wait_r <= '0;
      scrub_turn_r <= 1'b0;
    end else if (!scrub_turn_r) begin
      scrub_wait_r <= scrub_wait_r + 1'b1;
      scrub_turn_r <= (scrub_wait_r == SCRUB_WAIT_W'(SCRUB_WAIT - 1));
    end
  end

  // Both candidate sets are read at once and both results are registered,
  // and D1 selects by its own scrub flag. With one register for the chosen
  // result, synthesis put the choice, and so the set compare, ahead of the
  // read mux.
  assign o_snap_set = {scrub_set, pass_set};

  // A held D1 reads its own set again. The early hold steers the address,
  // because the late one drove the tag macros' address pins.
  assign o_tag_re = take || hold_early;
  assign o_tag_raddr = hold_early ? d1_set_r : d0_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r    <= 1'b0;
      d1_scrub_r    <= 1'b0;
      d1_first_r    <= 1'b0;
      d1_kill_r     <= 1'b0;
      d1_buffered_r <= '0;
    end else begin
      d1_valid_r <= take || hold;
      d1_first_r <= take_pass;
      d1_kill_r  <= hold && d1_dead;
      if (!hold) begin
        d1_scrub_r    <= take_scrub;
        d1_buffered_r <= pass_pick ? pass_buffered : '0;
      end
    end
  end

  // Loaded in every cycle without a hold. Only d1_valid_r says whether a
  // pass came with it. A held pass keeps the bad address flag that came
  // after its take.
  always_ff @(posedge i_clk) begin
    if (hold) begin
      d1_pass_r.bad_addr <= d1_pass.bad_addr;
    end else begin
      d1_pass_r              <= i_pass;
      d1_set_r               <= d0_set;
      d1_word_r              <= pass_pick ? pass_index[ENT_IDX_W-1] : i_scrub_word;
      d1_key_r               <= bank_key(set_t'(d0_set));
      d1_scrub_way_r         <= i_scrub_way;
      d1_tag_r               <= pass_blk[SET_W+:TAG_W];
      d1_snap_valid_r[0]     <= i_snap_valid[0];
      d1_snap_dirty_r[0]     <= i_snap_dirty[0];
      d1_snap_pending_r[0]   <= i_snap_pending[0];
      d1_snap_evicting_r[0]  <= i_snap_evicting[0];
      d1_snap_protected_r[0] <= i_snap_protected[0];
      d1_snap_plru_r[0]      <= i_snap_plru[0];
    end
  end

  // No scrub pass is taken while D1 holds one, so the scrub set's state
  // loads whenever D1 has no scrub pass, and the late hold only enables
  // the tracker set's registers, as many as before
  always_ff @(posedge i_clk) begin
    if (!(d1_valid_r && d1_scrub_r)) begin
      d1_snap_valid_r[1]     <= i_snap_valid[1];
      d1_snap_dirty_r[1]     <= i_snap_dirty[1];
      d1_snap_pending_r[1]   <= i_snap_pending[1];
      d1_snap_evicting_r[1]  <= i_snap_evicting[1];
      d1_snap_protected_r[1] <= i_snap_protected[1];
      d1_snap_plru_r[1]      <= i_snap_plru[1];
    end
  end

  // ---------------------------------------------------------------------
  // D1: hit or victim, data read
  // ---------------------------------------------------------------------

  assign d1_valid_ways = d1_snap_valid_r[d1_scrub_r];
  assign d1_dirty      = d1_snap_dirty_r[d1_scrub_r] | d1_dirty_late;
  assign d1_pending    = d1_snap_pending_r[d1_scrub_r];
  assign d1_evicting   = d1_snap_evicting_r[d1_scrub_r];
  assign d1_protected  = d1_snap_protected_r[d1_scrub_r];
  assign d1_plru       = d1_snap_plru_r[d1_scrub_r];

  // A write of the set still buffered at the take may come from the D3 pass
  // of the cycle before, whose dirty flag reaches the way state a cycle late,
  // after the snapshot. The buffer's bank names the way, so D1 marks it
  // dirty itself. A scrub pass waits for the buffer and never needs this.
  always_comb begin
    d1_dirty_late = '0;
    for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
      if (d1_buffered_r[bank]) begin
        d1_dirty_late[WAY_W'(bank>>1)^d1_key_r] = 1'b1;
      end
    end
  end

  assign o_tag_valid = d1_valid_ways;
  assign o_tag       = d1_tag_r;

  // The kill and the bad address flag name the tracker pass taken in the
  // cycle before
  assign d1_kill_now = d1_first_r && i_pass_kill;
  assign d1_dead     = d1_kill_r || d1_kill_now;

  always_comb begin
    d1_pass = d1_pass_r;
    d1_pass.bad_addr = d1_pass_r.bad_addr || (d1_first_r && i_pass_bad);
  end

  always_comb begin
    if (d1_scrub_r) begin
      rd_want = way_vec_t'(1) << d1_scrub_way_r;
      rd_want = rd_want & d1_valid_ways & ~d1_pending & ~d1_evicting;
    end else begin
      rd_want = i_hit & ~d1_pending & {WAYS{!d1_pass.bad_addr}};
    end
    rd_want = rd_want & {WAYS{d1_valid_r}};
  end

  always_comb begin
    if (d1_scrub_r) begin
      rd_may_want = way_vec_t'(1) << d1_scrub_way_r;
      rd_may_want = rd_may_want & d1_valid_ways & ~d1_pending & ~d1_evicting;
    end else begin
      rd_may_want = d1_valid_ways & ~d1_pending;
    end
  end

  // Bank {w ^ key, set[0]} holds way w of the D1 set. The bank of a held
  // write is masked directly rather than through the hold, which keeps the
  // tag compare's path to the macros short. With one hit the two are the
  // same.
  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_rd_bank
    localparam data_bank_t BANK = data_bank_t'(bank);

    assign rd_want_bank[bank] = (d1_set_r[0] == BANK[0]) && rd_want[BANK[DATA_BANK_W-1:1]^d1_key_r];
    assign rd_may_bank[bank] = (d1_set_r[0] == BANK[0]) &&
        rd_may_want[BANK[DATA_BANK_W-1:1]^d1_key_r];
    assign rd_en[bank] = rd_want_bank[bank] && !i_data_hold_req && !hold_buffered &&
        !(write_blocked && (d3_bank == BANK));
  end

  assign o_rd_en = rd_en;
  assign o_rd_row = {d1_set_r[SET_W-1:1], d1_word_r};

  // Victim: an empty way first, else pseudo-LRU among the candidates
  assign cand = ~(d1_pending | d1_evicting | d1_protected);
  assign cand_free = cand & ~d1_valid_ways;
  assign victim_way = (cand_free != '0) ? first_way(cand_free) : plru_pick(d1_plru, cand);

  assign o_d1_go = d1_valid_r && !hold;
  assign o_d1_live = d1_valid_r && !hold && !d1_dead;
  assign o_d1_scrub = d1_scrub_r;
  assign o_d1_pass = d1_pass;
  assign o_d1_set = d1_set_r;
  assign o_d1_word = d1_word_r;
  assign o_d1_way = d1_scrub_r ? d1_scrub_way_r : onehot_way(i_hit);
  assign o_d1_hit = (i_hit != '0);
  assign o_d1_hit_pending = ((i_hit & d1_pending) != '0);
  assign o_d1_rd = (rd_en != '0);
  assign o_d1_vic_ok = (cand != '0);
  assign o_d1_vic_way = victim_way;
  assign o_d1_vic_evict = d1_valid_ways[victim_way] && d1_dirty[victim_way];
  assign o_d1_tag = d1_tag_r;

  // Assertions
`ifndef SYNTHESIS
  a_take_free_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_pass |-> !pass_busy) and (take_scrub |-> !scrub_busy));
  a_sets_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d1_valid_r |-> (!i_d2_valid || (d1_set_r != i_d2_set)) &&
                     (!i_d3_valid || (d1_set_r != i_d3_set)));
  a_set_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_d2_valid || (d2_set_copy_r == i_d2_set)) && (!i_d3_valid || (d3_set_copy_r == i_d3_set)));
  a_pick_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (pass_pick == take_pass));
  a_scrub_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_turn_r |-> !take_pass);
  a_hold_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold |-> hold_early);
  a_scrub_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d1_valid_r && d1_scrub_r |-> !take_scrub);
  a_tracker_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_pass && take_scrub));
  // A second hit only comes with a tag error, and the pass then replays
  logic read_single;

  assign read_single = $onehot0(rd_want);

  a_hold_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold |-> !take && !rd_en[d3_bank] && (!read_single || (rd_en == '0)));
  a_read_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hold |-> (rd_en == rd_want_bank));
  // Stored tags hold every block index below the 32-bit DIR_BLOCKS
  logic d1_tag_fits_r;

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      d1_tag_fits_r <= ((BLK_W - SET_W + 1)'(pass_blk[BLK_W-1:SET_W]) <
                        (BLK_W - SET_W + 1)'(TAG_LIMIT));
    end
  end

  a_tag_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (d1_valid_r && d1_first_r && !d1_pass.bad_addr) |-> d1_tag_fits_r);
  a_scrub_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scrub_valid |-> (32'(i_scrub_set) < SETS));
`endif

endmodule
